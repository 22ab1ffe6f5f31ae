# =============================================================================
# config.py : reset configuration and specification figures
# =============================================================================

from dataclasses import dataclass, field

FC_P, FC_NP, FC_CPL = 0, 1, 2


@dataclass
class Config:
    """Configuration of the block as it leaves reset."""

    # outbound windows on the AXI slave
    mem_base: int = 0x0000_0000_0000_0000
    mem_limit: int = 0x0000_00FF_FFFF_FFFF
    mem_offset: int = 0
    io_base: int = 0x0000_0200_0000_0000
    io_limit: int = 0x0000_0200_0000_FFFF
    ecam_base: int = 0x0000_0100_0000_0000
    ecam_buses: int = 16
    secondary_bus: int = 1

    # inbound windows
    msi_base: int = 0xFEE0_0000
    msi_limit: int = 0xFEEF_FFFF

    # identity and modes
    root_id: int = 0x0000
    tag10: bool = True
    mrrs: int = 512
    mps: int = 512
    rcb: int = 64
    auto_restart: bool = True

    # data link timers, cycles
    ack_latency: int = 128
    replay_timeout: int = 1024
    fc_resend: int = 256
    init_timeout: int = 65536
    updfc_interval: int = 4096

    # transaction timers, cycles
    cpl_timeout: int = 1024 * 1024

    # advertisement of this side, (header, data); zero is infinite
    advertised: dict = field(default_factory=lambda: {
        FC_P: (64, 1024), FC_NP: (64, 64), FC_CPL: (0, 0)})

    # VC1 advertisement of this side
    advertised_vc1: dict = field(default_factory=lambda: {
        FC_P: (32, 512), FC_NP: (32, 32), FC_CPL: (0, 0)})

    # initial advertisement of the partner, or a function that gives it,
    # None for infinite credits, on VC0 and on VC1
    partner: object = None
    partner_vc1: object = None

    # TC/VC maps and VC1 enable, a vc.TcMap; None is the reset map
    vc_map: object = None

    @property
    def posted_limit(self):
        """Largest payload of an outbound memory write TLP."""
        return payload_limit(self.mps, self._partner_data(FC_P))

    @property
    def cpl_limit(self):
        """Largest payload of a completion sent by the block."""
        return payload_limit(self.mps, self._partner_data(FC_CPL))

    def posted_limit_of(self, vc):
        """Largest payload of an outbound memory write TLP on a VC."""
        return payload_limit(self.mps, self._partner_data(FC_P, vc))

    def cpl_limit_of(self, vc):
        """Largest payload of a completion sent by the block on a VC."""
        return payload_limit(self.mps, self._partner_data(FC_CPL, vc))

    def tc_map(self):
        if self.vc_map is None:
            from .vc import TcMap
            self.vc_map = TcMap()
        return self.vc_map

    def vc_of(self, tc):
        """VC of a TC under the current map, None when unmapped."""
        return self.tc_map().vc_of(tc)

    def _partner_data(self, fc_type, vc=0):
        source = self.partner_vc1 if vc else self.partner
        credits = source() if callable(source) else source
        return 0 if credits is None else credits[fc_type][1]


def advertisement(pq_hdrs, pq_bytes, npq_hdrs):
    """Credits this side advertises for its receive buffer sizes.

    One posted header credit per posted header entry and one data credit per
    16 bytes of the posted ring. Non-posted data credits equal the non-posted
    headers, as the requirements' 64 NPH and 64 NPD do. Completions are
    infinite.
    """
    return {FC_P: (pq_hdrs, pq_bytes // DATA_CREDIT_BYTES), FC_NP: (npq_hdrs, npq_hdrs),
            FC_CPL: (0, 0)}


# =============================================================================
# Max_Payload_Size
# =============================================================================

MPS_SIZES = (128, 256, 512)
DATA_CREDIT_BYTES = 16


def mps_code(size):
    return MPS_SIZES.index(size)


def payload_limit(mps, data_credits):
    """Outbound payload limit of one kind of TLP.

    The smaller of the MPS setting and the largest supported size that fits
    in the partner's initial data credits of that kind. Zero credits are
    infinite. Credits below one 128-byte payload are a flow control protocol
    error, and the limit is then taken as 128 bytes.
    """
    if data_credits == 0:
        return mps
    fitting = [size for size in MPS_SIZES if size <= DATA_CREDIT_BYTES * data_credits]
    return min(mps, max(fitting, default=MPS_SIZES[0]))


# =============================================================================
# Targets of the requirements
# =============================================================================

CLOCK_PERIOD_PS = 2778
LINK_RATE = 0.684
BEAT_BYTES = 128

THROUGHPUT_MIN = 0.95
THROUGHPUT_UNDER_ERRORS_MIN = 0.85
READ_TO_PHY_MAX_CYCLES = 10
WRITE_TO_AXI_MAX_CYCLES = 16
DL_UP_FALL_MAX_CYCLES = 4
CONTAINMENT_ERRORS_MAX_CYCLES = 512
CONTAINMENT_END_MAX_CYCLES = 1024

# UpdateFC-P and UpdateFC-NP share the one DLLP that the transmit data link
# appends to a beat each cycle, so neither can repeat in consecutive cycles.
UPDFC_GAP_MIN = 2


# An UPDFC_INTERVAL of 0 is taken as the longest interval the 16-bit field can
# give, so the timed UpdateFCs never stop and a lost one is always sent again.
UPDFC_INTERVAL_ZERO = 65_536


def updfc_interval_cycles(interval):
    """Cycles of the UpdateFC timer for an UPDFC_INTERVAL value."""
    return UPDFC_INTERVAL_ZERO if interval == 0 else interval


def updfc_longest_gap(interval):
    """Longest gap in cycles between UpdateFCs of one type on a quiet link."""
    return max(updfc_interval_cycles(interval), UPDFC_GAP_MIN)


def link_tlp_rate(payload_bytes, header_dws):
    """TLPs per clock the link carries with packets back to back.

    Each TLP takes its sequence DW, header, payload and LCRC DW, and the
    link carries LINK_RATE beats of 128 bytes per clock.
    """
    dws = 1 + header_dws + (payload_bytes + 3) // 4 + 1
    return LINK_RATE * (BEAT_BYTES // 4) / dws
