# =============================================================================
# vc.py : virtual channels, TC/VC maps and VC1 mode changes
# =============================================================================

from .config import FC_CPL, FC_NP, FC_P
from .transaction import AXI_DECERR, AXI_SLVERR, FenceModel

VC0, VC1 = 0, 1
VCS = (VC0, VC1)
TCS = 8
VC_IDS = 8

# VC1 advertisement of this side
VC1_ADVERTISED = {FC_P: (32, 512), FC_NP: (32, 32), FC_CPL: (0, 0)}

# AXI master ID of each VC's traffic
AXI_ID = {VC0: 0, VC1: 1}

ERR_VC_UNMAPPED = 23
ERR_VC_DISABLE = 24

# Register offsets
REG_VC_CTRL = 0x090
REG_VC_ARB = 0x094
REG_VC1_SHARE = 0x098
REG_VC_STATUS = 0x09C
REG_VC_DISCARD = 0x0A0

# VC_CTRL fields
VC_CTRL_VC1_EN = 1 << 0
VC_CTRL_MAP0_SHIFT = 8
VC_CTRL_MAP1_SHIFT = 16
VC_CTRL_MAP_MASK = 0xFF
VC_CTRL_WRITABLE = 0x00FE_FE01
VC_CTRL_RESET = 0x0000_0100

# VC_ARB fields
VC_ARB_VC0_SHIFT = 0
VC_ARB_VC1_SHIFT = 16
VC_ARB_WEIGHT_MASK = 0x3F
VC_ARB_WRITABLE = 0x003F_003F
WEIGHT_MAX = 64

# VC1_SHARE fields
SHARE_ENTRIES_MASK = 0x1FF
SHARE_BEATS_SHIFT = 16
SHARE_BEATS_MASK = 0x1FF
VC1_SHARE_WRITABLE = 0x01FF_01FF
VC1_SHARE_RESET = 0x0040_0020
TRACKER_ENTRIES = 256
OWED_BEATS = 448

# VC_STATUS fields and VC1 states
STATUS_READY = 1 << 0
STATUS_PENDING = 1 << 1
STATUS_STATE_SHIFT = 2
STATUS_STATE_MASK = 0x3 << STATUS_STATE_SHIFT
STATUS_IDLE = 1 << 4
VC_STATUS_RESET = STATUS_IDLE

NOT_IN_USE, FC_INIT1, FC_INIT2, NEGOTIATED = 0, 1, 2, 3
STATE_NAMES = ("not in use", "FC_INIT1", "FC_INIT2", "negotiated")

COUNT_MAX = 0xFFFF


# =============================================================================
# TC/VC map
# =============================================================================

class TcMap:
    """The two TC/VC maps and the VC1 enable of VC_CTRL.

    TC t is VC1 when VC1 is enabled and bit t of the VC1 map is set, else
    VC0 when bit t of the VC0 map is set, else unmapped. TC0 is always VC0.
    """

    def __init__(self, vc0=0x01, vc1=0x00, vc1_en=False):
        self.vc0 = (vc0 | 0x01) & 0xFF
        self.vc1 = vc1 & 0xFE
        self.vc1_en = bool(vc1_en)

    @classmethod
    def from_ctrl(cls, value):
        return cls(value >> VC_CTRL_MAP0_SHIFT & VC_CTRL_MAP_MASK,
                   value >> VC_CTRL_MAP1_SHIFT & VC_CTRL_MAP_MASK,
                   value & VC_CTRL_VC1_EN)

    def ctrl(self):
        """VC_CTRL value that holds this map."""
        return (self.vc1 << VC_CTRL_MAP1_SHIFT | self.vc0 << VC_CTRL_MAP0_SHIFT
                | (VC_CTRL_VC1_EN if self.vc1_en else 0))

    def vc_of(self, tc):
        """VC0, VC1 or None (unmapped) for a TC."""
        if tc == 0:
            return VC0
        if self.vc1_en and self.vc1 >> tc & 1:
            return VC1
        if self.vc0 >> tc & 1:
            return VC0
        return None

    def tcs_of(self, vc):
        return [tc for tc in range(TCS) if self.vc_of(tc) == vc]

    def copy(self):
        return TcMap(self.vc0, self.vc1, self.vc1_en)

    def __repr__(self):
        return f"TcMap(vc0={self.vc0:#04x}, vc1={self.vc1:#04x}, vc1_en={int(self.vc1_en)})"


def vc_ctrl_maps(value):
    return value & 0x00FF_FF00


def vc_ctrl_write(old, value, strobe=0xF):
    """(new VC_CTRL, pslverr) after a write.

    A write accepted while vc1_en is set that would change either map gets
    PSLVERR and changes no field, the enable included.
    """
    lanes = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
    new = (old & ~(VC_CTRL_WRITABLE & lanes)) | (value & VC_CTRL_WRITABLE & lanes)
    if old & VC_CTRL_VC1_EN and vc_ctrl_maps(new) != vc_ctrl_maps(old):
        return old, True
    return new, False


def weights(vc_arb):
    """(VC0, VC1) TLPs per round held in a VC_ARB value."""
    return (1 + (vc_arb >> VC_ARB_VC0_SHIFT & VC_ARB_WEIGHT_MASK),
            1 + (vc_arb >> VC_ARB_VC1_SHIFT & VC_ARB_WEIGHT_MASK))


def vc_arb_value(vc0_weight, vc1_weight):
    """VC_ARB value for weights of 1 to 64 TLPs per round."""
    for weight in (vc0_weight, vc1_weight):
        if not 1 <= weight <= WEIGHT_MAX:
            raise ValueError(f"weight {weight} outside 1 to {WEIGHT_MAX}")
    return (vc0_weight - 1) << VC_ARB_VC0_SHIFT | (vc1_weight - 1) << VC_ARB_VC1_SHIFT


def shares(vc1_share):
    """(entries, beats) kept for VC1, with values above the totals acting as the totals."""
    entries = min(vc1_share & SHARE_ENTRIES_MASK, TRACKER_ENTRIES)
    beats = min(vc1_share >> SHARE_BEATS_SHIFT & SHARE_BEATS_MASK, OWED_BEATS)
    return entries, beats


def vc1_share_value(entries, beats):
    return (beats & SHARE_BEATS_MASK) << SHARE_BEATS_SHIFT | (entries & SHARE_ENTRIES_MASK)


# =============================================================================
# TC at each port
# =============================================================================

def axi_request(tcmap, vc1_ready, tc, kind="mem"):
    """(VC, immediate response, error) of an AXI slave request that reached the link side.

    kind is "mem", "io" or "cfg". I/O and configuration requests go on TC0
    whatever the user field holds. A memory request whose TC is unmapped or
    maps to VC1 before VC1 is negotiated gets DECERR and raises VC_UNMAPPED.
    The DL_Up, containment and window rules of the release 1.0 model rank
    above this one.
    """
    if kind != "mem":
        return VC0, None, None
    vc = tcmap.vc_of(tc)
    if vc is None or (vc == VC1 and not vc1_ready):
        return None, AXI_DECERR, ERR_VC_UNMAPPED
    return vc, None, None


def request_tc(kind, user):
    """TC that an AXI slave request carries on the link."""
    return user & 0x7 if kind == "mem" else 0


def received_tlp(tcmap, head):
    """(VC, None) for a received TLP, or (None, "malformed") when the TC rules reject it.

    An unmapped TC is Malformed, and so is a message with a TC other than 0.
    """
    if (head.kind & 0x18) == 0x10 and head.tc != 0:
        return None, "malformed"
    vc = tcmap.vc_of(head.tc)
    if vc is None:
        return None, "malformed"
    return vc, None


def completion_vc_matches(tcmap, request_tc_value, completion_tc):
    """A completion is unexpected when it arrives on another VC than its request."""
    return tcmap.vc_of(completion_tc) == tcmap.vc_of(request_tc_value)


def inbound_axi_fields(tcmap, tc):
    """(AXI ID, user) of the AXI master burst of an inbound TLP with this TC."""
    vc = tcmap.vc_of(tc)
    if vc is None:
        raise ValueError(f"TC{tc} is unmapped, so its TLP never reaches the AXI master")
    return AXI_ID[vc], tc


def check_master_fields(tcmap, axi_id, user, kind):
    """Why an AXI master AW or AR is wrong for its user field, or None."""
    vc = tcmap.vc_of(user)
    if vc is None:
        return f"{kind} with user (TC) {user}, which is unmapped"
    if axi_id != AXI_ID[vc]:
        return f"{kind} ID {axi_id} for TC{user}, which maps to VC{vc} (ID {AXI_ID[vc]})"
    return None


# =============================================================================
# VC1 channel state
# =============================================================================

class Vc1Channel:
    """State of VC1 at one side of the link through every mode change.

    Calls follow the events of the addendum's mode change table. VC1 starts
    FC_INIT1 when it is enabled and VC0 is DL_Active, whichever comes last.
    It records the partner's credits from the first InitFC1 or InitFC2 of
    each type, moves to FC_INIT2 once it has all three, and is negotiated
    once FI2 is set and one InitFC2 set has been sent. Its receive side is
    open from the start of FC_INIT1 and only its transmission waits.
    """

    def __init__(self):
        self.enabled = False
        self.dl_active = False
        self.state = NOT_IN_USE
        self.partner_credits = {}
        self.fi2 = False
        self.init2_sets_sent = 0
        self.disable_after_restart = False
        self.events = []

    # -------------------------------------------------------------------------
    # Software and link events
    # -------------------------------------------------------------------------

    def enable(self):
        """vc1_en set."""
        self.enabled = True
        if self.dl_active and self.state == NOT_IN_USE:
            self._start()

    def disable(self, idle):
        """vc1_en cleared. Returns None, or ERR_VC_DISABLE when VC1 was not idle."""
        self.enabled = False
        if self.state == NOT_IN_USE or idle:
            self._clear()
            return None
        self.events.append("VC_DISABLE")
        self._clear()
        return ERR_VC_DISABLE

    def entered_dl_active(self):
        self.dl_active = True
        if self.enabled and self.state == NOT_IN_USE:
            self._start()

    def torn_down(self):
        """LinkUp loss, containment or link-disable: both VCs go down."""
        self.dl_active = False
        self._clear()

    # -------------------------------------------------------------------------
    # Flow control and TLPs of VC1 from the partner
    # -------------------------------------------------------------------------

    def fc_dllp_discarded(self, vc):
        """True when a flow control DLLP of this VC is discarded and counted."""
        return vc >= 2 or (vc == VC1 and not self.enabled)

    def initfc(self, phase, fc_type, header, data):
        """InitFC1 (phase 1) or InitFC2 (phase 2) of VC1 received."""
        if self.state == FC_INIT1 and fc_type not in self.partner_credits:
            self.partner_credits[fc_type] = (header, data)
            if len(self.partner_credits) == 3:
                self.state = FC_INIT2
                self.events.append("FC_INIT2")
        elif self.state == FC_INIT2 and phase == 2:
            self.fi2 = True

    def updatefc(self):
        if self.state == FC_INIT2:
            self.fi2 = True

    def tlp(self):
        """A VC1 TLP from the partner. Returns "accepted" or "malformed"."""
        if self.state == NOT_IN_USE:
            return "malformed"
        if self.state == FC_INIT2:
            self.fi2 = True
        return "accepted"

    def init2_set_sent(self):
        if self.state == FC_INIT2:
            self.init2_sets_sent += 1

    def step(self):
        """Leave FC_INIT2 once FI2 is set and an InitFC2 set has gone."""
        if self.state == FC_INIT2 and self.fi2 and self.init2_sets_sent:
            self.state = NEGOTIATED
            self.events.append("negotiated")

    # -------------------------------------------------------------------------
    # Status
    # -------------------------------------------------------------------------

    @property
    def ready(self):
        return self.state == NEGOTIATED

    @property
    def receiving(self):
        return self.state != NOT_IN_USE

    def status(self, idle=True):
        value = self.state << STATUS_STATE_SHIFT
        if self.ready:
            value |= STATUS_READY
        if self.enabled and not self.ready:
            value |= STATUS_PENDING
        if idle:
            value |= STATUS_IDLE
        return value

    def _start(self):
        self.state = FC_INIT1
        self.partner_credits = {}
        self.fi2 = False
        self.init2_sets_sent = 0
        self.events.append("FC_INIT1")

    def _clear(self):
        self.state = NOT_IN_USE
        self.partner_credits = {}
        self.fi2 = False
        self.init2_sets_sent = 0


def map_write(tcmap, old_ctrl, value, strobe=0xF):
    """(new map, pslverr) of a VC_CTRL write for a model that tracks the map."""
    new, error = vc_ctrl_write(old_ctrl, value, strobe)
    return TcMap.from_ctrl(new), error


# =============================================================================
# Counters
# =============================================================================

class VcDiscardCounter:
    """VC_DISCARD: flow control DLLPs with a good CRC for VC 2 to 7, or VC1 while disabled."""

    def __init__(self):
        self.count = 0

    def received(self, vc, vc1_en, times=1):
        if vc >= 2 or (vc == VC1 and not vc1_en):
            self.count = min(self.count + times, COUNT_MAX)
            return True
        return False

    def clear(self):
        self.count = 0


# =============================================================================
# Admission shares of the tracker
# =============================================================================

class Admission:
    """Tracker entries and owed R beats shared between the VCs.

    While VC1 is enabled, VC0 is admitted only within the totals less
    VC1's share, and VC1 within the totals. With VC1 disabled VC0 has the
    totals.
    """

    def __init__(self, vc1_share=VC1_SHARE_RESET, vc1_en=False):
        self.share_entries, self.share_beats = shares(vc1_share)
        self.vc1_en = vc1_en
        self.entries = {VC0: 0, VC1: 0}
        self.beats = {VC0: 0, VC1: 0}

    def set_share(self, vc1_share):
        self.share_entries, self.share_beats = shares(vc1_share)

    def limits(self, vc):
        """(entries, beats) that requests of vc may hold."""
        if vc == VC0 and self.vc1_en:
            return TRACKER_ENTRIES - self.share_entries, OWED_BEATS - self.share_beats
        return TRACKER_ENTRIES, OWED_BEATS

    def can_admit(self, vc, beats=0):
        entries_limit, beats_limit = self.limits(vc)
        total_entries = sum(self.entries.values())
        total_beats = sum(self.beats.values())
        if total_entries + 1 > TRACKER_ENTRIES or total_beats + beats > OWED_BEATS:
            return False
        if vc == VC0 and self.vc1_en:
            return self.entries[VC0] + 1 <= entries_limit and self.beats[VC0] + beats <= beats_limit
        return True

    def admit(self, vc, beats=0):
        if not self.can_admit(vc, beats):
            return False
        self.entries[vc] += 1
        self.beats[vc] += beats
        return True

    def release(self, vc, beats=0):
        self.entries[vc] -= 1
        self.beats[vc] -= beats


# =============================================================================
# Weighted round robin between the VCs
# =============================================================================

class WeightedRoundRobin:
    """VC arbiter at TLP boundaries: each VC takes up to its weight of TLPs per turn.

    A VC with nothing it can send gives its turn away.
    """

    def __init__(self, vc0_weight=1, vc1_weight=1):
        self.weights = {VC0: vc0_weight, VC1: vc1_weight}
        self.turn = VC0
        self.taken = 0

    def set_weights(self, vc0_weight, vc1_weight):
        self.weights = {VC0: vc0_weight, VC1: vc1_weight}

    def pick(self, ready):
        """The VC that sends next, given {vc: can send}, or None."""
        other = 1 - self.turn
        if not ready.get(self.turn) and not ready.get(other):
            return None
        used_up = self.taken >= self.weights[self.turn]
        if ready.get(other) and (not ready.get(self.turn) or used_up):
            self.turn, self.taken = other, 0
        elif used_up:
            self.taken = 0
        self.taken += 1
        return self.turn


def weight_share(vc0_weight, vc1_weight):
    """Share of TLPs each VC takes with both loaded: (VC0, VC1)."""
    total = vc0_weight + vc1_weight
    return vc0_weight / total, vc1_weight / total


def share_error_points(counts, vc0_weight, vc1_weight):
    """Largest distance in percentage points of a VC's share of TLPs from its weight's share."""
    total = counts[VC0] + counts[VC1]
    if not total:
        raise ValueError("no TLP counted")
    want = weight_share(vc0_weight, vc1_weight)
    return max(abs(100 * counts[vc] / total - 100 * want[vc]) for vc in VCS)


# =============================================================================
# Per-VC ordering domains
# =============================================================================

class PerVc:
    """One instance of an ordering model per VC, so each VC is its own domain."""

    def __init__(self, factory):
        self.models = {vc: factory() for vc in VCS}

    def __getitem__(self, vc):
        return self.models[vc]

    @property
    def errors(self):
        return [f"VC{vc}: {text}" for vc in VCS for text in self.models[vc].errors]


def vc_of_id(axi_id):
    """VC of an AXI master burst from its ID."""
    return VC1 if axi_id == AXI_ID[VC1] else VC0


class VcFenceModel:
    """The inbound fence rules of each VC alone, from the AXI master handshakes.

    Each handshake goes to its VC's FenceModel by its ID, so a read or MSI
    waits only for the B responses of its own VC's writes. bursts_before
    counts the write bursts of the read's own VC received ahead of it.
    """

    def __init__(self):
        self.models = PerVc(FenceModel)

    def aw_issued(self, cycle, address, is_msi, axi_id):
        self.models[vc_of_id(axi_id)].aw_issued(cycle, address, is_msi)

    def b_received(self, axi_id):
        self.models[vc_of_id(axi_id)].b_received()

    def ar_issued(self, cycle, address, bursts_before, axi_id):
        self.models[vc_of_id(axi_id)].ar_issued(cycle, address, bursts_before)

    @property
    def errors(self):
        return self.models.errors


# =============================================================================
# AXI slave response order
# =============================================================================

class ResponseOrder:
    """Responses of each AXI slave ID against the order of its requests.

    An error response takes its request's place in the ID's order, so it
    waits for older responses of that ID. expect() gives the responses a
    request may get, as a set of AXI codes, or None for any.
    """

    def __init__(self, kind):
        self.kind = kind
        self.queues = {}
        self.errors = []
        self.checked = 0

    def request(self, axi_id, allowed=None, note=""):
        self.queues.setdefault(axi_id, []).append((allowed, note))

    def response(self, cycle, axi_id, resp):
        queue = self.queues.get(axi_id)
        if not queue:
            self.errors.append(f"cycle {cycle}: {self.kind} response on ID {axi_id} with none owed")
            return
        allowed, note = queue.pop(0)
        self.checked += 1
        if allowed is not None and resp not in allowed:
            names = sorted(RESPONSE_NAMES[code] for code in allowed)
            self.errors.append(f"cycle {cycle}: {self.kind} on ID {axi_id} {note} got "
                               f"{RESPONSE_NAMES[resp]}, expected {' or '.join(names)}")

    def owed(self):
        return sum(len(queue) for queue in self.queues.values())


RESPONSE_NAMES = {0: "OKAY", 1: "EXOKAY", AXI_SLVERR: "SLVERR", AXI_DECERR: "DECERR"}
