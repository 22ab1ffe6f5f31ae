# =============================================================================
# partner.py : link partner data link layer with fault injection
# =============================================================================

import collections
import random

from cocotbext.pcie.core.dllp import Dllp, DllpType, FcScale

from frp_model.vc import VC1_ADVERTISED, TcMap, WeightedRoundRobin

from . import crc
from .lphy import DLLP, TLP, Packet

SEQ_MOD = 4096
HDR_MOD = 256
DATA_MOD = 4096

FC_P, FC_NP, FC_CPL = 0, 1, 2
FC_NAMES = ("P", "NP", "CPL")

DL_INACTIVE = "DL_Inactive"
DL_INIT1 = "FC_INIT1"
DL_INIT2 = "FC_INIT2"
DL_ACTIVE = "DL_Active"

VC1_OFF = "VC1 off"
VC1_INIT1 = "VC1 FC_INIT1"
VC1_INIT2 = "VC1 FC_INIT2"
VC1_ACTIVE = "VC1 active"

FC_KINDS = ("InitFC1", "InitFC2", "UpdateFC")

SILENT = "silent"
SILENT_UNTIL_RETRAIN = "silent until retrain"

INIT1_TYPES = (DllpType.INIT_FC1_P, DllpType.INIT_FC1_NP, DllpType.INIT_FC1_CPL)
INIT2_TYPES = (DllpType.INIT_FC2_P, DllpType.INIT_FC2_NP, DllpType.INIT_FC2_CPL)
UPDATE_TYPES = (DllpType.UPDATE_FC_P, DllpType.UPDATE_FC_NP, DllpType.UPDATE_FC_CPL)

# Advertisement of the block at reset, from the specification
BLOCK_ADVERTISEMENT = {FC_P: (64, 1024), FC_NP: (64, 64), FC_CPL: (0, 0)}

DEFAULT_CREDITS = {FC_P: (64, 512), FC_NP: (32, 32), FC_CPL: (0, 0)}
DEFAULT_VC1_CREDITS = {FC_P: (64, 512), FC_NP: (32, 32), FC_CPL: (0, 0)}

# every TC on VC0, the map of a device whose software has set up no VC
PARTNER_VC0_MAP = 0xFF
# smallest legal advertisement: one header, and data for one MPS-sized TLP
TINY_CREDITS = {FC_P: (1, 32), FC_NP: (1, 1), FC_CPL: (0, 0)}

COVER_POINTS = (
    "block_seq_wrap",
    "block_replay",
    "block_replay_spans_wrap",
    "nak_mid_block_replay",
    "partner_seq_wrap",
    "partner_replay",
    "partner_replay_spans_wrap",
    "nak_mid_partner_replay",
    "partner_replay_num_rollover",
    "duplicate_from_block",
    "bad_tlp_from_block",
    "nullified_to_block",
    "tlp_waiting_on_credit",
    "link_down_partner_fc_init1",
    "link_down_partner_fc_init2",
    "link_down_partner_dl_active",
    "link_down_block_fc_init1",
    "link_down_block_fc_init2",
    "link_down_mid_block_replay",
    "link_down_mid_partner_replay",
    "vc1_negotiated",
    "vc1_tlp_from_block",
    "vc1_tlp_to_block",
    "vc1_tlp_waiting_on_credit",
    "vc1_fc_discarded",
    "vc1_fc_fault_injected",
    "link_down_vc1_fc_init1",
    "link_down_vc1_fc_init2",
    "link_down_vc1_active",
)


# =============================================================================
# TLP classification
# =============================================================================

def tlp_fc(tlp):
    """Flow control type and (header, data) credits of a TLP."""
    fmt = tlp[0] >> 5
    kind = tlp[0] & 0x1F
    length = ((tlp[2] & 0x3) << 8) | tlp[3]
    has_data = bool(fmt & 0x2)
    if has_data and length == 0:
        length = 1024
    data = (length + 3) // 4 if has_data else 0
    if kind in (0x0A, 0x0B):
        return FC_CPL, 1, data
    if kind & 0x18 == 0x10:
        return FC_P, 1, data
    if kind == 0x00 and has_data:
        return FC_P, 1, data
    return FC_NP, 1, data


def seq_after(a, b):
    """True when sequence a is later than b in the 12-bit window."""
    return 0 < (a - b) % SEQ_MOD < SEQ_MOD // 2


def tlp_tc(tlp):
    return (tlp[1] >> 4) & 0x7


def fc_dllp(kind_types, fc_type, hdr, data, vc=0):
    dllp = Dllp()
    dllp.type = kind_types[fc_type]
    dllp.vc = vc
    dllp.hdr_scale = FcScale(0)
    dllp.data_scale = FcScale(0)
    dllp.hdr_fc = hdr & 0xFF
    dllp.data_fc = data & 0xFFF
    return dllp


def fc_kind(dllp):
    """"InitFC1", "InitFC2", "UpdateFC" or None, and the FC type, of a DLLP."""
    for kind, types in zip(FC_KINDS, (INIT1_TYPES, INIT2_TYPES, UPDATE_TYPES)):
        if dllp.type in types:
            return kind, types.index(dllp.type)
    return None, None


KIND_TYPES = dict(zip(FC_KINDS, (INIT1_TYPES, INIT2_TYPES, UPDATE_TYPES)))


# =============================================================================
# VC1 of the partner
# =============================================================================

class Vc1Link:
    """Flow control state of the partner's VC1.

    The credit fields mirror those of VC0 in LinkPartner: tx_limit and
    tx_consumed count the block's VC1 credits, rx_allocated and rx_received
    the partner's own.
    """

    def __init__(self, credits):
        self.credits = dict(credits)
        self.queue = collections.deque()
        self.enabled = False
        self.enable_at = None
        self.reset()

    def reset(self):
        self.state = VC1_OFF
        self.block_fc = {}
        self.block_init1_seen = False
        self.block_init2_seen = False
        self.block_fc_corrupted = False
        self.init1_sent_at = None
        self.fi2_source_sent_at = None
        self.initfc_queue = collections.deque()
        self.initfc_sets_sent = 0
        self.init2_sets_sent = 0
        self.fi2 = False
        self.initfc_due = None
        self.tx_limit = {}
        self.tx_consumed = {t: [0, 0] for t in range(3)}
        self.rx_allocated = {t: list(self.credits[t]) for t in range(3)}
        self.rx_received = {t: [0, 0] for t in range(3)}
        self.credit_returns = collections.deque()
        self.updfc_pending = set()
        self.updfc_due = None


# =============================================================================
# Partner
# =============================================================================

class LinkPartner:
    """The far data link layer: replay, Ack/Nak, credits and FC init.

    Faults are injected through rates, one-shot requests and the tx_filter
    and rx_filter hooks. Faults of the block seen here go to violations.
    """

    def __init__(self, seed=2, name="partner", credits=None, ack_latency=100,
                 replay_timeout=1500, fc_resend=200, updfc_interval=2000,
                 credit_return_delay=8, check_block_init=True, vc1_credits=None,
                 vc0_map=PARTNER_VC0_MAP, vc1_map=0x00, vc_weights=(1, 1)):
        self.name = name
        self.rng = random.Random(seed)
        self.credits = dict(credits or DEFAULT_CREDITS)
        self.ack_latency = ack_latency
        self.replay_timeout = replay_timeout
        self.fc_resend = fc_resend
        self.updfc_interval = updfc_interval
        self.credit_return_delay = credit_return_delay
        self.check_block_init = check_block_init
        self.expected_block_credits = dict(BLOCK_ADVERTISEMENT)
        self.expected_block_vc1_credits = dict(VC1_ADVERTISED)
        self.max_payload = None

        # VC1: its own map, credits and queue, and the VC arbiter
        self.vc1 = Vc1Link(vc1_credits or DEFAULT_VC1_CREDITS)
        self.vc_map = TcMap(vc0_map, vc1_map, False)
        self.arbiter = WeightedRoundRobin(*vc_weights)
        self.vc1_send_in_init2 = False
        self.ignore_vc0_credits = False
        self.ignore_vc1_credits = False
        self.credits_held = {0: False, 1: False}
        self.fc_faults = []
        self._picked_vc = 0

        # fault injection towards the block
        self.tlp_error_rate = 0.0
        self.dllp_error_rate = 0.0
        self.dllp_drop_rate = 0.0
        self.dllp_repeat_rate = 0.0
        self.ack_extra_delay = 0
        self.nullify_count = 0
        self.corrupt_next_tlps = 0
        self.tx_filter = None
        self.timed_acknaks = []

        # InitFC held back in DL_Init: None, SILENT or SILENT_UNTIL_RETRAIN
        self.init_silence = None

        # fault injection on what the block sends
        self.rx_tlp_error_rate = 0.0
        self.rx_dllp_error_rate = 0.0
        self.rx_filter = None

        # transaction layer
        self.on_tlp = None
        self.on_tlp_sent = None
        self.tl_queue = collections.deque()
        self.tl_stamp = 0
        self.inject = collections.deque()

        self.cycle = 0
        self.violations = []
        self.events = []
        self.stats = collections.Counter()
        self.cover = collections.Counter({name: 0 for name in COVER_POINTS})
        self.lost_tx = []
        self.link_up = False
        self.period = 0
        self.flush_on_link_down = False
        self.flushed = 0
        self.state = DL_INACTIVE
        self._reset_dl()

    @property
    def vc1_credits(self):
        """The partner's VC1 advertisement, {FC type: (header, data)}."""
        return self.vc1.credits

    @property
    def hold_vc1_credits(self):
        return self.credits_held[1]

    @hold_vc1_credits.setter
    def hold_vc1_credits(self, held):
        self.credits_held[1] = bool(held)

    # -------------------------------------------------------------------------
    # State
    # -------------------------------------------------------------------------

    def _reset_dl(self):
        self.state = DL_INACTIVE
        self.next_transmit_seq = 0
        self.ackd_seq = SEQ_MOD - 1
        self.replay = collections.deque()
        self.replay_queue = collections.deque()
        self.replay_num = 0
        self.replay_timer = None

        self.next_rcv_seq = 0
        self.nak_scheduled = False
        self.ack_due = None
        self.acknak = None
        self.bad_since_accept = False

        self.block_fc = {}
        self.block_init1_seen = False
        self.block_init2_seen = False
        self.block_active_seen = False
        self.block_high_seq = None
        self.block_replaying = False
        self.block_resending = False
        self.block_init1_sets = 0
        self.block_init2_sets = 0
        self.fi2_trigger_sent = None
        self.initfc_queue = collections.deque()
        self.initfc_sets_sent = 0
        self.initfc_due = None

        self.tx_limit = {}
        self.tx_consumed = {t: [0, 0] for t in range(3)}
        self.rx_allocated = {t: list(self.credits[t]) for t in range(3)}
        self.rx_received = {t: [0, 0] for t in range(3)}
        self.credit_returns = collections.deque()
        self.updfc_pending = set()
        self.updfc_due = None
        if hasattr(self, "vc1"):
            self.vc1.reset()

    def violation(self, text):
        self.violations.append(f"cycle {self.cycle}: {text}")

    def event(self, text):
        self.events.append((self.cycle, text))

    def link_changed(self, up, cycle):
        self.cycle = cycle
        self.link_up = up
        if up:
            self.event("LinkUp")
            self.period += 1
            self._reset_dl()
            self.state = DL_INIT1
            self._queue_initfc()
        else:
            self.event("LinkDown")
            self._cover_link_down()
            for seq, frame, note in self.replay:
                self.lost_tx.append((seq, note))
            self.stats["replay_discarded"] += len(self.replay)
            self._reset_dl()
            self.inject.clear()
            self.timed_acknaks = []
            if self.flush_on_link_down:
                self.flushed += len(self.tl_queue) + len(self.vc1.queue)
                self.tl_queue.clear()
                self.vc1.queue.clear()

    def retrained(self, cycle):
        """The LPHY starts a retrain, and LinkUp stays high through it.

        A partner held silent until a retrain restarts its InitFC exchange
        from FC_INIT1, as a partner does whose first sets were lost.
        """
        self.cycle = cycle
        self.stats["retrains"] += 1
        self.event(f"Recovery in {self.state}")
        if self.init_silence != SILENT_UNTIL_RETRAIN or self.state not in (DL_INIT1, DL_INIT2):
            return
        self.init_silence = None
        self._reset_dl()
        self.state = DL_INIT1
        self._queue_initfc()

    def block_phase(self):
        """State of the block as the packets it sent show it."""
        if self.block_active_seen:
            return DL_ACTIVE
        if self.block_init2_seen:
            return "FC_INIT2"
        if self.block_init1_seen:
            return "FC_INIT1"
        return DL_INACTIVE

    def _cover_link_down(self):
        if self.vc1.state != VC1_OFF:
            self.cover[f"link_down_vc1_{self.vc1.state.split()[-1].lower()}"] += 1
        if self.state != DL_INACTIVE:
            self.cover[f"link_down_partner_{self.state.lower()}"] += 1
        if self.block_phase() in (DL_INIT1, DL_INIT2):
            self.cover[f"link_down_block_{self.block_phase().lower()}"] += 1
        if self.block_replaying:
            self.cover["link_down_mid_block_replay"] += 1
        if self.replay_queue:
            self.cover["link_down_mid_partner_replay"] += 1

    def assume_active(self):
        """Start in DL_Active, as if the link had been up before the test."""
        self.link_up = True
        self._reset_dl()
        self.block_fc = dict(self.expected_block_credits)
        for t in range(3):
            hdr, data = self.block_fc[t]
            self.tx_limit[t] = [hdr or None, data or None]
        self.block_init2_seen = True
        self.fi2_trigger_sent = self.cycle
        self.state = DL_ACTIVE
        self.event("assumed DL_Active")
        self._vc1_start()

    def enter_state(self, state):
        self.event(f"{self.state} -> {state}")
        self.state = state

    # -------------------------------------------------------------------------
    # Transaction layer side
    # -------------------------------------------------------------------------

    def send_tlp(self, tlp, note=None, vc=None):
        """Queue a TLP (bytes) for transmission in DL_Active.

        The partner's own TC/VC map chooses the VC unless vc is given. A TC
        that the map leaves unmapped goes on VC0, so that a test can send
        what this partner's software would never send.
        """
        if self.flush_on_link_down and not self.link_up:
            self.flushed += 1
            return
        if vc is None:
            vc = self.vc_map.vc_of(tlp_tc(tlp))
            if vc is None:
                self.stats["tx_unmapped_tc"] += 1
                vc = 0
        fc_type, hdr, data = tlp_fc(tlp)
        self.tl_stamp += 1
        queue = self.vc1.queue if vc == 1 else self.tl_queue
        queue.append((self.tl_stamp, bytes(tlp), fc_type, hdr, data, note))

    # -------------------------------------------------------------------------
    # VC1 control
    # -------------------------------------------------------------------------

    def set_vc_map(self, vc0=None, vc1=None):
        """The partner's TC/VC maps (bit t for TC t). TC0 stays on VC0."""
        if vc0 is not None:
            self.vc_map.vc0 = (vc0 | 0x01) & 0xFF
        if vc1 is not None:
            self.vc_map.vc1 = vc1 & 0xFE

    def set_vc_weights(self, vc0_weight, vc1_weight):
        """TLPs per round of each VC in the partner's transmit arbiter."""
        self.arbiter.set_weights(vc0_weight, vc1_weight)

    def set_tc_map(self, tcmap):
        """The partner's maps from a TcMap. The enable goes with enable_vc1()."""
        self.set_vc_map(tcmap.vc0, tcmap.vc1)

    def enable_vc1(self, vc_map=None, credits=None, at=None):
        """Enable VC1 now, or at cycle at, with the partner's maps and VC1 credits when given.

        Its FC_INIT1 starts once VC0 is DL_Active, and again after every
        later entry to DL_Active while it stays enabled. New credits apply
        from the next VC1 FC_INIT1.
        """
        if vc_map is not None:
            self.set_tc_map(vc_map)
        if credits is not None:
            self.vc1.credits = dict(credits)
            if self.vc1.state == VC1_OFF:
                self.vc1.reset()
        if at is not None and at > self.cycle:
            self.vc1.enable_at = at
            return
        self.vc1.enable_at = None
        self.vc1.enabled = True
        self.vc_map.vc1_en = True
        self.event("VC1 enabled")
        if self.state == DL_ACTIVE:
            self._vc1_start()

    def disable_vc1(self):
        """Take VC1 out of use. Queued VC1 TLPs are dropped and counted."""
        self.vc1.enabled = False
        self.vc1.enable_at = None
        self.vc_map.vc1_en = False
        self.stats["vc1_dropped_on_disable"] += len(self.vc1.queue)
        self.vc1.queue.clear()
        self.vc1.reset()
        self.event("VC1 disabled")

    def hold_credits(self, vc, held=True):
        """Withhold every credit return of one VC while held, then return them."""
        self.credits_held[vc] = held

    def vc1_ready(self):
        return self.vc1.state == VC1_ACTIVE

    vc1_negotiated = vc1_ready

    @staticmethod
    def tlp_is_vc1(item):
        """True for an entry of a credit return queue that belongs to VC1."""
        return len(item) > 4 and item[4] == 1

    def vc1_idle(self):
        return not self.vc1.queue

    def send_fc_dllp(self, kind, fc_type, vc, hdr, data, bad_crc=False):
        """Send an InitFC1, InitFC2 or UpdateFC of any VC ahead of everything."""
        dllp = fc_dllp(KIND_TYPES[kind], fc_type, hdr, data, vc=vc)
        self.send_raw_dllp(dllp, bad_crc=bad_crc)

    def inject_fc_faults(self, vc=1, kinds=FC_KINDS, drop=0, corrupt=0, repeat=0):
        """Fault the next flow control DLLPs of a VC: drop, then corrupt, then repeat.

        Each count applies to that many DLLPs of the given kinds, in that
        order, before the rate faults are drawn.
        """
        for action, count in (("drop", drop), ("corrupt", corrupt), ("repeat", repeat)):
            for _ in range(count):
                self.fc_faults.append((vc, tuple(kinds), action))

    def _vc1_start(self):
        vc1 = self.vc1
        if not vc1.enabled or vc1.state != VC1_OFF or self.state != DL_ACTIVE:
            return
        vc1.reset()
        vc1.state = VC1_INIT1
        self.event("VC1 FC_INIT1")
        self._vc1_queue_initfc()

    def send_raw(self, packet):
        """Send a packet as it is, ahead of everything, in any state."""
        self.inject.append(packet)

    def send_raw_dllp(self, dllp, bad_crc=False):
        frame = bytearray(crc.frame_dllp(dllp.pack()))
        if bad_crc:
            frame[4] ^= 0x01
        self.send_raw(Packet(DLLP, bytes(frame), note=f"raw {dllp.type.name}"))

    def send_raw_tlp(self, seq, tlp, nullify=False):
        self.send_raw(Packet(TLP, crc.frame_tlp(seq, tlp, nullify), err=nullify, note="raw TLP"))

    def send_acknak_at(self, cycle, kind, seq):
        """Send an Ack or Nak naming seq at the given cycle, ahead of everything queued."""
        self.timed_acknaks.append((cycle, kind, seq % SEQ_MOD))

    def _send_timed_acknaks(self):
        due = [item for item in self.timed_acknaks if item[0] <= self.cycle]
        if not due:
            return
        self.timed_acknaks = [item for item in self.timed_acknaks if item[0] > self.cycle]
        for _, kind, seq in sorted(due, key=lambda item: item[0]):
            self.stats[f"timed_{kind}"] += 1
            self.send_raw_dllp(Dllp.create_nak(seq) if kind == "nak" else Dllp.create_ack(seq))

    def nak_storm(self, count):
        for _ in range(count):
            self.send_raw_dllp(Dllp.create_nak((self.next_rcv_seq - 1) % SEQ_MOD))
        self.stats["naks_injected"] += count

    def outstanding(self):
        return len(self.replay)

    def idle(self):
        return (not self.tl_queue and not self.vc1.queue and not self.replay and not self.replay_queue
                and not self.inject and self.acknak is None and self.ack_due is None)

    # -------------------------------------------------------------------------
    # Credits
    # -------------------------------------------------------------------------

    def _tx_has_credit(self, fc_type, hdr, data):
        limit = self.tx_limit.get(fc_type)
        if limit is None:
            return False
        if self.ignore_vc0_credits:
            return True
        consumed = self.tx_consumed[fc_type]
        hdr_ok = limit[0] is None or (limit[0] - (consumed[0] + hdr)) % HDR_MOD <= HDR_MOD // 2
        data_ok = limit[1] is None or (limit[1] - (consumed[1] + data)) % DATA_MOD <= DATA_MOD // 2
        return hdr_ok and data_ok

    def _tx_consume(self, fc_type, hdr, data):
        consumed = self.tx_consumed[fc_type]
        consumed[0] = (consumed[0] + hdr) % HDR_MOD
        consumed[1] = (consumed[1] + data) % DATA_MOD

    def _rx_account(self, fc_type, hdr, data, note):
        advertised = self.credits[fc_type]
        received = self.rx_received[fc_type]
        received[0] = (received[0] + hdr) % HDR_MOD
        received[1] = (received[1] + data) % DATA_MOD
        allocated = self.rx_allocated[fc_type]
        if advertised[0] and (allocated[0] - received[0]) % HDR_MOD > HDR_MOD // 2:
            self.violation(f"block exceeded {FC_NAMES[fc_type]} header credits ({note})")
        if advertised[1] and (allocated[1] - received[1]) % DATA_MOD > DATA_MOD // 2:
            self.violation(f"block exceeded {FC_NAMES[fc_type]} data credits ({note})")
        self.credit_returns.append((self.cycle + self.credit_return_delay, fc_type, hdr, data))

    def _return_credits(self):
        # VC1 returns go with VC0's, so a test that paces this call paces both
        self._vc1_return_credits()
        if self.credits_held[0]:
            return
        while self.credit_returns and self.credit_returns[0][0] <= self.cycle:
            _, fc_type, hdr, data = self.credit_returns.popleft()
            advertised = self.credits[fc_type]
            if not advertised[0] and not advertised[1]:
                continue

            # An infinite field stays at zero in every UpdateFC
            allocated = self.rx_allocated[fc_type]
            if advertised[0]:
                allocated[0] = (allocated[0] + hdr) % HDR_MOD
            if advertised[1]:
                allocated[1] = (allocated[1] + data) % DATA_MOD
            self.updfc_pending.add(fc_type)

    def _vc1_has_credit(self, fc_type, hdr, data):
        vc1 = self.vc1
        limit = vc1.tx_limit.get(fc_type)
        if limit is None:
            return False
        if self.ignore_vc1_credits:
            return True
        consumed = vc1.tx_consumed[fc_type]
        hdr_ok = limit[0] is None or (limit[0] - (consumed[0] + hdr)) % HDR_MOD <= HDR_MOD // 2
        data_ok = limit[1] is None or (limit[1] - (consumed[1] + data)) % DATA_MOD <= DATA_MOD // 2
        return hdr_ok and data_ok

    def _vc1_consume(self, fc_type, hdr, data):
        consumed = self.vc1.tx_consumed[fc_type]
        consumed[0] = (consumed[0] + hdr) % HDR_MOD
        consumed[1] = (consumed[1] + data) % DATA_MOD

    def _vc1_rx_account(self, fc_type, hdr, data, note):
        vc1 = self.vc1
        advertised = vc1.credits[fc_type]
        received = vc1.rx_received[fc_type]
        received[0] = (received[0] + hdr) % HDR_MOD
        received[1] = (received[1] + data) % DATA_MOD
        allocated = vc1.rx_allocated[fc_type]
        if advertised[0] and (allocated[0] - received[0]) % HDR_MOD > HDR_MOD // 2:
            self.violation(f"block exceeded VC1 {FC_NAMES[fc_type]} header credits ({note})")
        if advertised[1] and (allocated[1] - received[1]) % DATA_MOD > DATA_MOD // 2:
            self.violation(f"block exceeded VC1 {FC_NAMES[fc_type]} data credits ({note})")
        vc1.credit_returns.append((self.cycle + self.credit_return_delay, fc_type, hdr, data, 1))

    def _vc1_return_credits(self):
        vc1 = self.vc1
        if self.credits_held[1] or vc1.state == VC1_OFF:
            return
        while vc1.credit_returns and vc1.credit_returns[0][0] <= self.cycle:
            _, fc_type, hdr, data, _ = vc1.credit_returns.popleft()
            advertised = vc1.credits[fc_type]
            if not advertised[0] and not advertised[1]:
                continue
            allocated = vc1.rx_allocated[fc_type]
            if advertised[0]:
                allocated[0] = (allocated[0] + hdr) % HDR_MOD
            if advertised[1]:
                allocated[1] = (allocated[1] + data) % DATA_MOD
            vc1.updfc_pending.add(fc_type)

    # -------------------------------------------------------------------------
    # Receive
    # -------------------------------------------------------------------------

    def receive(self, packet, cycle):
        self.cycle = cycle
        packets = [packet]
        if self.rx_filter is not None:
            packets = self.rx_filter(packet, self)
        for item in packets:
            self._receive_one(item)

    def _corrupt(self, data, lo, hi):
        data = bytearray(data)
        bit = self.rng.randrange(lo * 8, hi * 8)
        data[bit // 8] ^= 1 << (bit % 8)
        return bytes(data)

    def _receive_one(self, packet):
        injected = False
        if packet.kind == DLLP:
            if self.rx_dllp_error_rate and self.rng.random() < self.rx_dllp_error_rate:
                # a VC1 DLLP lost here could be the block's first VC1 InitFC2
                if packet.data[0] & 0x07:
                    self.vc1.block_fc_corrupted = True
                packet = Packet(DLLP, self._corrupt(packet.data, 0, 6))
                injected = True
                self.stats["rx_dllp_corrupted"] += 1
            self._receive_dllp(packet, injected)
        else:
            if self.rx_tlp_error_rate and self.rng.random() < self.rx_tlp_error_rate:
                data = bytearray(packet.data)
                bit = self.rng.choice(range(8, 16)) if self.rng.random() < 0.05 else \
                    self.rng.randrange(32, len(data) * 8)
                data[bit // 8] ^= 1 << (bit % 8)
                packet = Packet(TLP, bytes(data))
                injected = True
                self.stats["rx_tlp_corrupted"] += 1
            self._receive_tlp(packet, injected)

    def _receive_dllp(self, packet, injected):
        self.stats["rx_dllp"] += 1
        if not crc.dllp_ok(packet.data):
            self.stats["rx_dllp_bad"] += 1
            if not injected:
                self.violation(f"DLLP with bad CRC from the block: {packet.data.hex()}")
            return
        if packet.data[6:8] != b"\x00\x00":
            self.violation("DLLP trailing bytes are not zero")
        try:
            dllp = Dllp.unpack(packet.data[:4])
        except Exception:
            self.stats["rx_dllp_unknown"] += 1
            self.violation(f"undecodable DLLP {packet.data.hex()}")
            return
        if self.state == DL_INACTIVE:
            return

        kind, fc_type = fc_kind(dllp)
        if kind is not None and dllp.vc != 0:
            self._receive_fc_other_vc(dllp, kind, fc_type)
        elif dllp.type in (DllpType.ACK, DllpType.NAK):
            self._receive_acknak(dllp)
        elif dllp.type in INIT1_TYPES or dllp.type in INIT2_TYPES:
            self._receive_initfc(dllp)
        elif dllp.type in UPDATE_TYPES:
            self._receive_updatefc(dllp)
        else:
            self.stats[f"rx_dllp_{dllp.type.name}"] += 1

    def _receive_initfc(self, dllp):
        phase2 = dllp.type in INIT2_TYPES
        fc_type = (INIT2_TYPES if phase2 else INIT1_TYPES).index(dllp.type)
        self.stats["rx_initfc2" if phase2 else "rx_initfc1"] += 1
        if dllp.vc != 0:
            return
        if self.state == DL_ACTIVE and not phase2:
            self.violation("InitFC1 from the block while the partner is DL_Active")
        self.block_init1_seen = True
        if phase2:
            self.block_init2_seen = True
            if fc_type == FC_CPL:
                self.block_init2_sets += 1
        elif fc_type == FC_CPL:
            self.block_init1_sets += 1
        value = (dllp.hdr_fc, dllp.data_fc)
        if dllp.hdr_scale or dllp.data_scale:
            self.violation("InitFC from the block with a scale field set")
        if self.check_block_init and value != self.expected_block_credits[fc_type]:
            self.violation(f"block advertised {FC_NAMES[fc_type]} {value}, "
                           f"expected {self.expected_block_credits[fc_type]}")

        if self.state == DL_INIT1 and fc_type not in self.block_fc:
            self.block_fc[fc_type] = value
            if len(self.block_fc) == 3:
                self.event("FI1")
                for t in range(3):
                    hdr, data = self.block_fc[t]
                    self.tx_limit[t] = [hdr or None, data or None]
        if self.state == DL_INIT2 and phase2:
            self._fi2()

    def _receive_updatefc(self, dllp):
        fc_type = UPDATE_TYPES.index(dllp.type)
        self.block_active_seen = True
        self.stats["rx_updatefc"] += 1
        if dllp.vc != 0:
            return
        if self.state == DL_INIT1:
            return
        if self.state == DL_INIT2:
            self._fi2()
        if not self.block_init2_seen and self.block_init1_sets == 0:
            self.violation("UpdateFC from the block before any InitFC")
        self._advance_limit(self.tx_limit.get(fc_type), dllp, f"UpdateFC {FC_NAMES[fc_type]}")

    def _receive_fc_other_vc(self, dllp, kind, fc_type):
        self.stats[f"rx_vc{dllp.vc}_{kind}"] += 1
        if dllp.vc >= 2:
            self.violation(f"{kind} for VC{dllp.vc} from the block")
            return
        vc1 = self.vc1
        if kind == "UpdateFC":
            self.block_active_seen = True
        if vc1.state == VC1_OFF:
            self.stats["vc1_fc_discarded"] += 1
            self.cover["vc1_fc_discarded"] += 1
            return
        if dllp.hdr_scale or dllp.data_scale:
            self.violation(f"VC1 {kind} from the block with a scale field set")
        if kind == "UpdateFC":
            self._vc1_receive_updatefc(dllp, fc_type)
            return

        phase2 = kind == "InitFC2"
        value = (dllp.hdr_fc, dllp.data_fc)
        if self.check_block_init and value != self.expected_block_vc1_credits[fc_type]:
            self.violation(f"block advertised VC1 {FC_NAMES[fc_type]} {value}, "
                           f"expected {self.expected_block_vc1_credits[fc_type]}")
        vc1.block_init1_seen = True
        if phase2:
            vc1.block_init2_seen = True
        if vc1.state == VC1_ACTIVE:
            if not phase2:
                self.stats["vc1_initfc1_while_active"] += 1
            return
        if vc1.state == VC1_INIT1 and fc_type not in vc1.block_fc:
            vc1.block_fc[fc_type] = value
            if len(vc1.block_fc) == 3:
                self.event("VC1 FI1")
                for t in range(3):
                    hdr, data = vc1.block_fc[t]
                    vc1.tx_limit[t] = [hdr or None, data or None]
        if vc1.state == VC1_INIT2 and phase2:
            self._vc1_fi2()

    def _vc1_receive_updatefc(self, dllp, fc_type):
        vc1 = self.vc1
        if vc1.state == VC1_INIT1:
            return
        if vc1.state == VC1_INIT2:
            self._vc1_fi2()
        if not vc1.block_init1_seen and not vc1.block_fc_corrupted:
            self.violation("VC1 UpdateFC from the block before any VC1 InitFC")
        if vc1.fi2_source_sent_at is None:
            self.violation("VC1 UpdateFC from the block before the partner sent anything that "
                           "could set its VC1 FI2")
        self._advance_limit(vc1.tx_limit.get(fc_type), dllp, f"VC1 UpdateFC {FC_NAMES[fc_type]}")

    def _advance_limit(self, limit, dllp, name):
        """Move a transmit credit limit to an UpdateFC, checking each field's step."""
        if limit is None:
            return
        for index, value, mod in ((0, dllp.hdr_fc, HDR_MOD), (1, dllp.data_fc, DATA_MOD)):
            if limit[index] is None:
                if value:
                    self.violation(f"{name} nonzero for infinite credits")
                continue
            step = (value - limit[index]) % mod
            if step >= mod // 2:
                self.violation(f"{name} moved the limit back or too far")
                continue
            limit[index] = value

    def _vc1_fi2(self):
        # As at the block, FC_INIT2 ends only once an InitFC2 set has gone out
        vc1 = self.vc1
        if not vc1.fi2:
            self.event("VC1 FI2")
        vc1.fi2 = True
        if vc1.init2_sets_sent:
            self._vc1_active()

    def _vc1_active(self):
        vc1 = self.vc1
        self.event("VC1 negotiated")
        vc1.state = VC1_ACTIVE
        vc1.initfc_queue.clear()
        vc1.initfc_due = None
        vc1.updfc_due = self.cycle + self.updfc_interval
        vc1.updfc_pending.update(t for t in range(3) if vc1.credits[t] != (0, 0))
        self.cover["vc1_negotiated"] += 1

    def _fi2(self):
        self.event("FI2")
        self.enter_state(DL_ACTIVE)
        self.initfc_queue.clear()
        self.initfc_due = None
        self.updfc_due = self.cycle + self.updfc_interval
        self.updfc_pending.update(t for t in range(3) if self.credits[t] != (0, 0))
        self._vc1_start()

    def _receive_acknak(self, dllp):
        nak = dllp.type == DllpType.NAK
        self.stats["rx_nak" if nak else "rx_ack"] += 1
        self.block_active_seen = True
        if self.state != DL_ACTIVE:
            self.stats["rx_acknak_not_active"] += 1
            return
        seq = dllp.seq
        outstanding = (self.next_transmit_seq - 1 - self.ackd_seq) % SEQ_MOD
        ahead = (seq - self.ackd_seq) % SEQ_MOD
        if ahead > outstanding:
            self.violation(f"{'Nak' if nak else 'Ack'} {seq} names an unsent TLP "
                           f"(AckD {self.ackd_seq}, next {self.next_transmit_seq})")
            return
        replaying = bool(self.replay_queue)
        if ahead:
            self._purge(seq)
        if nak:
            if replaying:
                self.cover["nak_mid_partner_replay"] += 1
            self.stats["replays_nak"] += 1
            self._start_replay()

    def _purge(self, seq):
        while self.replay and not seq_after(self.replay[0][0], seq):
            self.replay.popleft()
        self.ackd_seq = seq
        self.replay_num = 0
        self.replay_timer = self.cycle if self.replay else None
        if self.replay_queue:
            self.replay_queue = collections.deque(
                item for item in self.replay_queue if seq_after(item[0], seq))

    def _start_replay(self):
        if not self.replay:
            return
        self.replay_queue = collections.deque(self.replay)
        self.cover["partner_replay"] += 1
        if self.replay[0][0] > self.replay[-1][0]:
            self.cover["partner_replay_spans_wrap"] += 1
        self.replay_num = (self.replay_num + 1) % 4
        if self.replay_num == 0:
            self.stats["replay_num_rollover"] += 1
            self.cover["partner_replay_num_rollover"] += 1
        self.replay_timer = self.cycle

    def _receive_tlp(self, packet, injected):
        self.stats["rx_tlp"] += 1
        seq, tlp, good, inverted = crc.unframe_tlp(packet.data)
        if seq is None:
            self.violation("TLP frame too short")
            return
        if packet.data[2:4] != b"\x00\x00":
            self.violation("sequence DW bytes 2 and 3 are not zero")
        if inverted:
            self.stats["rx_nullified"] += 1
            return
        if not good:
            self.cover["bad_tlp_from_block"] += 1
            self.stats["rx_tlp_bad"] += 1
            if not injected:
                got = int.from_bytes(packet.data[-4:], "little")
                self.violation(f"TLP with bad LCRC from the block, seq {seq}: LCRC {got:#010x}, "
                               f"expected {crc.lcrc(seq, tlp):#010x}, {len(tlp) // 4} DWs, "
                               f"header {tlp[:16].hex()}")
            self._bad_tlp()
            return
        self._track_block_replay(seq)
        self.block_active_seen = True
        if self.state == DL_INIT2:
            self._fi2()
        if self.state != DL_ACTIVE:
            self.stats["rx_tlp_not_active"] += 1
            if not self.block_init2_seen:
                self.violation("TLP from the block before it sent InitFC2")
            return
        if seq == self.next_rcv_seq:
            if seq == SEQ_MOD - 1:
                self.cover["block_seq_wrap"] += 1
            self.next_rcv_seq = (seq + 1) % SEQ_MOD
            self.nak_scheduled = False
            self.bad_since_accept = False
            if self.ack_due is None:
                self.ack_due = self.cycle + self.ack_latency + self.ack_extra_delay
            self.stats["rx_tlp_accepted"] += 1
            fc_type, hdr, data = tlp_fc(tlp)
            if self._receive_vc(tlp, seq) == 1:
                self._vc1_rx_account(fc_type, hdr, data, f"seq {seq}")
            else:
                self._rx_account(fc_type, hdr, data, f"seq {seq}")
            if self.max_payload is not None and 16 * data > self.max_payload:
                self.violation(f"TLP of {16 * data} bytes above the partner's MPS of "
                               f"{self.max_payload}, seq {seq}, header {tlp[:16].hex()}")
            if self.on_tlp is not None:
                self.on_tlp(tlp, seq)
        elif seq_after(self.next_rcv_seq, seq):
            self.stats["rx_tlp_duplicate"] += 1
            self.cover["duplicate_from_block"] += 1
            self.acknak = self.acknak or "ack"
        else:
            self.stats["rx_tlp_gap"] += 1
            if not self.bad_since_accept:
                self.violation(f"sequence gap from the block: got {seq}, expected {self.next_rcv_seq}")
            self._bad_tlp()

    def _receive_vc(self, tlp, seq):
        """VC of an accepted TLP from the block by the partner's map, after the TC checks."""
        tc = tlp_tc(tlp)
        where = f"seq {seq}, header {tlp[:16].hex()}"
        if (tlp[0] & 0x18) == 0x10 and tc != 0:
            self.violation(f"message with TC{tc} from the block, {where}")
        vc = self.vc_map.vc_of(tc)
        if vc is None:
            self.violation(f"TLP with TC{tc}, unmapped at the partner, from the block, {where}")
            return 0
        if vc == 0:
            return 0
        vc1 = self.vc1
        self.cover["vc1_tlp_from_block"] += 1
        self.stats["rx_vc1_tlp"] += 1
        if vc1.init1_sent_at is None:
            self.violation(f"VC1 TLP from the block before the partner sent its VC1 InitFC1, {where}")
        elif vc1.fi2_source_sent_at is None:
            self.violation(f"VC1 TLP from the block before the partner sent anything that could "
                           f"set its VC1 FI2, {where}")
        elif not vc1.block_init2_seen and not vc1.block_fc_corrupted:
            self.violation(f"VC1 TLP from the block before it sent a VC1 InitFC2, {where}")
        if vc1.state == VC1_INIT2:
            self._vc1_fi2()
        return 1

    def _track_block_replay(self, seq):
        # A TLP that is not later than the newest one seen is a resend. The
        # replay ends with the resend of that newest TLP.
        if self.block_high_seq is None or seq_after(seq, self.block_high_seq):
            self.block_high_seq = seq
            self.block_replaying = False
            self.block_resending = False
            return
        if not self.block_resending:
            self.block_resending = True
            self.cover["block_replay"] += 1
            if seq > self.block_high_seq:
                self.cover["block_replay_spans_wrap"] += 1
        if seq == self.block_high_seq:
            self.block_resending = False
        self.block_replaying = self.block_resending

    def _bad_tlp(self):
        self.bad_since_accept = True
        if self.state != DL_ACTIVE:
            return
        if not self.nak_scheduled:
            self.nak_scheduled = True
            self.acknak = "nak"

    # -------------------------------------------------------------------------
    # Timers
    # -------------------------------------------------------------------------

    def tick(self, cycle):
        self.cycle = cycle
        if self.vc1.enable_at is not None and cycle >= self.vc1.enable_at:
            self.enable_vc1()
        if self.state == DL_INACTIVE:
            return

        if self.state in (DL_INIT1, DL_INIT2):
            if self.initfc_due is not None and cycle >= self.initfc_due and not self.initfc_queue:
                self._queue_initfc()
            if self.state == DL_INIT1 and len(self.block_fc) == 3 and self.initfc_sets_sent:
                self.enter_state(DL_INIT2)
                self._queue_initfc()
            return

        self._return_credits()
        self._vc1_tick(cycle)
        self._send_timed_acknaks()
        if self.ack_due is not None and cycle >= self.ack_due:
            self.acknak = self.acknak or "ack"
        if self.replay_timer is not None and cycle - self.replay_timer >= self.replay_timeout:
            self.stats["replays_timer"] += 1
            self._start_replay()
        if self.updfc_due is not None and cycle >= self.updfc_due:
            self.updfc_pending.update(t for t in range(3) if self.credits[t] != (0, 0))
            self.updfc_due = cycle + self.updfc_interval

    def _vc1_tick(self, cycle):
        vc1 = self.vc1
        if vc1.state == VC1_OFF:
            return
        if vc1.state in (VC1_INIT1, VC1_INIT2):
            if vc1.initfc_due is not None and cycle >= vc1.initfc_due and not vc1.initfc_queue:
                self._vc1_queue_initfc()
            if vc1.state == VC1_INIT1 and len(vc1.block_fc) == 3 and vc1.initfc_sets_sent:
                vc1.state = VC1_INIT2
                self.event("VC1 FC_INIT2")
                self._vc1_queue_initfc()
            return
        if vc1.updfc_due is not None and cycle >= vc1.updfc_due:
            vc1.updfc_pending.update(t for t in range(3) if vc1.credits[t] != (0, 0))
            vc1.updfc_due = cycle + self.updfc_interval

    def _vc1_queue_initfc(self):
        vc1 = self.vc1
        types = INIT2_TYPES if vc1.state == VC1_INIT2 else INIT1_TYPES
        vc1.initfc_queue.clear()
        for t in range(3):
            hdr, data = vc1.credits[t]
            vc1.initfc_queue.append(fc_dllp(types, t, hdr, data, vc=1))
        vc1.initfc_due = self.cycle + self.fc_resend

    def _vc1_fc_packet(self):
        vc1 = self.vc1
        if vc1.state in (VC1_INIT1, VC1_INIT2) and vc1.initfc_queue:
            dllp = vc1.initfc_queue.popleft()
            if dllp.type in INIT1_TYPES and vc1.init1_sent_at is None:
                vc1.init1_sent_at = self.cycle
            if dllp.type in INIT2_TYPES and vc1.fi2_source_sent_at is None:
                vc1.fi2_source_sent_at = self.cycle
            packet = self._dllp_packet(dllp, "VC1 InitFC")
            if not vc1.initfc_queue:
                vc1.initfc_sets_sent += 1
                if dllp.type in INIT2_TYPES:
                    vc1.init2_sets_sent += 1
                    if vc1.fi2:
                        self._vc1_active()
            return packet
        if vc1.state == VC1_ACTIVE and vc1.updfc_pending:
            fc_type = min(vc1.updfc_pending)
            vc1.updfc_pending.discard(fc_type)
            hdr, data = vc1.rx_allocated[fc_type]
            return self._dllp_packet(fc_dllp(UPDATE_TYPES, fc_type, hdr, data, vc=1), "VC1 UpdateFC")
        return None

    def _queue_initfc(self):
        types = INIT2_TYPES if self.state == DL_INIT2 else INIT1_TYPES
        self.initfc_queue.clear()
        for t in range(3):
            hdr, data = self.credits[t]
            self.initfc_queue.append(fc_dllp(types, t, hdr, data))
        self.initfc_due = self.cycle + self.fc_resend

    # -------------------------------------------------------------------------
    # Transmit
    # -------------------------------------------------------------------------

    def pull_tx(self):
        """Next packet for the LPHY, in DLLP and replay priority order."""
        while True:
            if self.inject:
                return self.inject.popleft()
            packet = self._next_packet()
            if packet is None:
                return None
            packets = [packet]
            shot = self._fc_fault(packet) if self.fc_faults and packet.kind == DLLP else None
            if shot is not None:
                packets = shot
            elif self.tx_filter is not None:
                packets = self.tx_filter(packet, self)
            elif packet.kind == DLLP:
                packets = self._dllp_faults(packet)
            if not packets:
                self.stats["tx_dropped"] += 1
                continue
            for extra in reversed(packets[1:]):
                self.inject.appendleft(extra)
            return packets[0]

    def _fc_fault(self, packet):
        dllp = Dllp.unpack(packet.data[:4])
        kind, _ = fc_kind(dllp)
        if kind is None:
            return None
        for index, (vc, kinds, action) in enumerate(self.fc_faults):
            if vc == dllp.vc and kind in kinds:
                del self.fc_faults[index]
                self.stats[f"vc{vc}_fc_{action}"] += 1
                self.cover["vc1_fc_fault_injected"] += vc == 1
                if action == "drop":
                    return []
                if action == "corrupt":
                    return [Packet(DLLP, self._corrupt(packet.data, 0, 6), note="corrupted")]
                return [packet, packet]
        return None

    def _dllp_faults(self, packet):
        if self.dllp_drop_rate and self.rng.random() < self.dllp_drop_rate:
            return []
        if self.dllp_error_rate and self.rng.random() < self.dllp_error_rate:
            self.stats["tx_dllp_corrupted"] += 1
            return [Packet(DLLP, self._corrupt(packet.data, 0, 6), note="corrupted")]
        if self.dllp_repeat_rate and self.rng.random() < self.dllp_repeat_rate:
            self.stats["tx_dllp_repeated"] += 1
            return [packet, packet]
        return [packet]

    def _dllp_packet(self, dllp, note):
        self.stats[f"tx_{dllp.type.name}"] += 1
        return Packet(DLLP, crc.frame_dllp(dllp.pack()), note=note)

    def _next_packet(self):
        if self.inject:
            return self.inject.popleft()
        if self.state == DL_INACTIVE:
            return None

        if self.state in (DL_INIT1, DL_INIT2):
            if self.init_silence is not None:
                self.stats["initfc_held"] += len(self.initfc_queue)
                self.initfc_queue.clear()
                return None
            if self.initfc_queue:
                dllp = self.initfc_queue.popleft()
                if not self.initfc_queue:
                    self.initfc_sets_sent += 1
                if dllp.type in INIT2_TYPES and self.fi2_trigger_sent is None:
                    self.fi2_trigger_sent = self.cycle
                return self._dllp_packet(dllp, "InitFC")
            return None

        # Ack and Nak first
        if self.acknak is not None:
            kind = self.acknak
            self.acknak = None
            seq = (self.next_rcv_seq - 1) % SEQ_MOD
            if kind == "nak":
                dllp = Dllp.create_nak(seq)
                if self.block_replaying:
                    self.cover["nak_mid_block_replay"] += 1
                self.block_replaying = True
            else:
                dllp = Dllp.create_ack(seq)
                self.ack_due = None
            return self._dllp_packet(dllp, kind)

        # UpdateFC
        if self.updfc_pending:
            fc_type = min(self.updfc_pending)
            self.updfc_pending.discard(fc_type)
            hdr, data = self.rx_allocated[fc_type]
            return self._dllp_packet(fc_dllp(UPDATE_TYPES, fc_type, hdr, data), "UpdateFC")
        packet = self._vc1_fc_packet()
        if packet is not None:
            return packet

        # replayed TLPs
        if self.replay_queue:
            seq, frame, note = self.replay_queue.popleft()
            self.stats["tx_tlp_replayed"] += 1
            return Packet(TLP, frame, note=note)

        # new TLPs
        item = self._pick_tlp()
        if item is None:
            return None
        return self._transmit_new(item)

    def _pick_tlp(self):
        if (self.next_transmit_seq - self.ackd_seq - 1) % SEQ_MOD >= SEQ_MOD // 2 - 1:
            return None
        first = self._first_sendable(self.tl_queue, self._tx_has_credit, "tlp_waiting_on_credit")
        second = None
        vc1 = self.vc1
        if vc1.queue and (vc1.state == VC1_ACTIVE
                          or (self.vc1_send_in_init2 and vc1.state == VC1_INIT2)):
            second = self._first_sendable(vc1.queue, self._vc1_has_credit,
                                          "vc1_tlp_waiting_on_credit")
        if first is None and second is None:
            return None
        if second is None:
            self._picked_vc = 0
        else:
            self._picked_vc = self.arbiter.pick({0: first is not None, 1: True})
        if self._picked_vc == 1:
            vc1.queue.remove(second)
            return second
        self.tl_queue.remove(first)
        return first

    def _first_sendable(self, queue, has_credit, cover):
        # posted TLPs go in order, and nothing passes an older posted TLP
        oldest_posted = None
        for item in queue:
            if item[2] == FC_P:
                oldest_posted = item[0]
                break
        for item in queue:
            stamp, tlp, fc_type, hdr, data, note = item
            if fc_type != FC_P and oldest_posted is not None and oldest_posted < stamp:
                continue
            if has_credit(fc_type, hdr, data):
                return item
            self.cover[cover] += 1
            if fc_type == FC_P:
                return None
        return None

    def _transmit_new(self, item):
        stamp, tlp, fc_type, hdr, data, note = item
        seq = self.next_transmit_seq
        vc = self._picked_vc
        if self.nullify_count:
            self.nullify_count -= 1
            self.stats["tx_nullified"] += 1
            self.cover["nullified_to_block"] += 1
            (self.vc1.queue if vc == 1 else self.tl_queue).appendleft(item)
            return Packet(TLP, crc.frame_tlp(seq, tlp, nullify=True), err=True, note="nullified")
        if vc == 1:
            if self.vc1.fi2_source_sent_at is None:
                self.vc1.fi2_source_sent_at = self.cycle
            self._vc1_consume(fc_type, hdr, data)
            self.stats["tx_vc1_tlp"] += 1
            self.cover["vc1_tlp_to_block"] += 1
        else:
            self._tx_consume(fc_type, hdr, data)
        if self.on_tlp_sent is not None:
            self.on_tlp_sent(tlp)
        frame = crc.frame_tlp(seq, tlp)
        self.replay.append((seq, frame, note))
        if seq == SEQ_MOD - 1:
            self.cover["partner_seq_wrap"] += 1
        self.next_transmit_seq = (seq + 1) % SEQ_MOD
        if self.replay_timer is None:
            self.replay_timer = self.cycle
        self.stats["tx_tlp"] += 1
        wire = frame
        if self.corrupt_next_tlps:
            self.corrupt_next_tlps -= 1
            wire = self._corrupt_tlp(frame)
        elif self.tlp_error_rate and self.rng.random() < self.tlp_error_rate:
            wire = self._corrupt_tlp(frame)
        return Packet(TLP, wire, note=note)

    def _corrupt_tlp(self, frame):
        self.stats["tx_tlp_corrupted"] += 1
        data = bytearray(frame)
        positions = [0, 1] + list(range(4, len(data)))
        byte = self.rng.choice(positions)
        data[byte] ^= 1 << self.rng.randrange(8)
        return bytes(data)
