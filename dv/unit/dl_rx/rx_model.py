# =============================================================================
# rx_model.py : LPHY beat packer and receive data link model
# =============================================================================

from dl_packets import (BEAT_DWS, DL_ACTIVE, ERR_BAD_DLLP, ERR_BAD_TLP, ERR_DUP_TLP,
                        ERR_NULLIFIED, MASK32, SEQ_MOD, framed_dllp, framed_tlp,
                        header_is_4dw)
from cocotbext.pcie.core.dllp import DllpType

SLOTS = 4
RX_SLOTS = 5
VCS = 2
REPORT_DELAY = 5
OUTPUT_DELAY = 6
DUP_WINDOW = 2048
ERR_CNT_W = 3  # err_o holds a 3-bit count per error kind
ERR_DELAY = 1  # err_o follows the other per-beat reports by one cycle


# =============================================================================
# Packets
# =============================================================================

class Packet:
    """One TLP or DLLP as framed on the LPHY, with its place once packed."""

    def __init__(self, kind, words, flag=False):
        self.kind = kind
        self.words = words
        self.flag = flag
        self.start = None
        self.end = None

    @property
    def is_tlp(self):
        return self.kind == "tlp"


class Tlp(Packet):
    def __init__(self, seq, body, crc="good", flag=False):
        super().__init__("tlp", framed_tlp(seq, body, nullified=(crc == "null"), bad=(crc == "bad")), flag)
        self.seq = seq
        self.body = body
        self.crc = crc
        self.outcome = None

    @property
    def header(self):
        words = (list(self.body[:4]) + [0, 0, 0, 0])[:4]
        if not header_is_4dw(self.body[0]):
            words[3] = 0
        return words


class DllpPacket(Packet):
    def __init__(self, dllp=None, raw=None, bad=False, flag=False):
        super().__init__("dllp", framed_dllp(dllp, raw, bad), flag)
        self.dllp = dllp
        self.raw = raw
        self.bad = bad


# =============================================================================
# Packer
# =============================================================================

class Beat:
    def __init__(self, words):
        self.words = words
        self.sops = []
        self.eops = []

    def ports(self):
        """Values for the LPHY receive ports, markers packed from slot 0."""
        data = 0
        for i, dw in enumerate(self.words):
            data |= (dw & MASK32) << (32 * i)
        sop = sop_pos = sop_dllp = eop = eop_pos = eop_err = 0
        for slot, (pos, packet) in enumerate(sorted(self.sops, key=lambda item: item[0])):
            sop |= 1 << slot
            sop_pos |= pos << (5 * slot)
            sop_dllp |= int(not packet.is_tlp) << slot
        for slot, (pos, packet) in enumerate(sorted(self.eops, key=lambda item: item[0])):
            eop |= 1 << slot
            eop_pos |= pos << (5 * slot)
            eop_err |= int(packet.flag) << slot
        return data, sop, sop_pos, sop_dllp, eop, eop_pos, eop_err


class Packer:
    """Places packets into beats with random idle DWs between them.

    A beat gets at most four starts and four ends. A packet that would break
    either limit is moved on by one DW at a time.
    """

    def __init__(self, rng, idle_chance=0.3, idle_max=6):
        self.rng = rng
        self.idle_chance = idle_chance
        self.idle_max = idle_max
        self.position = 0
        self.starts = {}
        self.ends = {}
        self.words = {}
        self.packets = []

    def add(self, packet, gap=None):
        if gap is None:
            gap = self.rng.randint(1, self.idle_max) if self.rng.random() < self.idle_chance else 0
        self.position += gap
        size = len(packet.words)
        while True:
            first = self.position // BEAT_DWS
            last = (self.position + size - 1) // BEAT_DWS
            if self.starts.get(first, 0) < SLOTS and self.ends.get(last, 0) < SLOTS:
                break
            self.position += 1
        start, end = self.position, self.position + size - 1
        self.starts[start // BEAT_DWS] = self.starts.get(start // BEAT_DWS, 0) + 1
        self.ends[end // BEAT_DWS] = self.ends.get(end // BEAT_DWS, 0) + 1
        for i, dw in enumerate(packet.words):
            self.words[start + i] = dw
        packet.start = divmod(start, BEAT_DWS)
        packet.end = divmod(end, BEAT_DWS)
        self.packets.append(packet)
        self.position = end + 1
        return packet

    def pad_to_beat(self):
        self.position += -self.position % BEAT_DWS

    def beats(self):
        count = -(-self.position // BEAT_DWS)
        beats = []
        for index in range(count):
            words = [self.words.get(index * BEAT_DWS + i, self.rng.getrandbits(32)) for i in range(BEAT_DWS)]
            beats.append(Beat(words))
        for packet in self.packets:
            beats[packet.start[0]].sops.append((packet.start[1], packet))
            beats[packet.end[0]].eops.append((packet.end[1], packet))
        return beats


# =============================================================================
# Receive rules
# =============================================================================

class RxModel:
    """Expected outputs of the receive data link for a schedule of beats.

    A beat driven in cycle t has its per-beat reports (Ack/Nak, flow control,
    TLP seen, errors and the sequence state) observed in cycle t+5, and leaves
    on rx_tlp in cycle t+6. A beat that ends with a TLP open waits for the next
    valid beat and leaves one cycle before that beat would.
    """

    def __init__(self, ack_latency, vc1_en=False):
        self.ack_latency = ack_latency
        self.vc1_en = vc1_en
        self.next_seq = 0
        self.reports = {}
        self.outputs = {}
        self.events = {}
        self.seq_at = {}

    # -------------------------------------------------------------------------
    # Per-beat decisions
    # -------------------------------------------------------------------------

    def run(self, schedule, beats, state_at, ctm_at=None, vc1_at=None):
        """schedule: {cycle: beat index}; state_at(cycle) gives dl_state.

        vc1_at(cycle) gives the VC1 enable, which the tests change only while
        no beat is in the pipeline.
        """
        order = sorted(schedule)
        for cycle in order:
            beat = beats[schedule[cycle]]
            active = state_at(cycle) == DL_ACTIVE and not (ctm_at and ctm_at(cycle))
            vc1_en = vc1_at(cycle) if vc1_at else self.vc1_en
            self._decide(cycle, beat, active, vc1_en)
            if not active:
                self.next_seq = 0
        for number, cycle in enumerate(order):
            index = schedule[cycle]
            when = cycle + OUTPUT_DELAY
            if self._open_at_end(beats, index):
                if number + 1 < len(order):
                    when = max(when, order[number + 1] + OUTPUT_DELAY - 1)
                else:
                    continue
            self.outputs[when] = self._output_beat(beats, index)

    def _decide(self, cycle, beat, active, vc1_en):
        report = {"err": 0, "seen": 0, "seen_maybe": 0, "acknak": None,
                  "fc": [[None] * 3 for _ in range(VCS)], "slots": {}, "discard": 0}
        events = []
        for slot, (_, packet) in enumerate(sorted(beat.eops, key=lambda item: item[0])):
            if packet.is_tlp:
                self._tlp(packet, active, report, events)
            else:
                self._dllp(packet, report, slot, vc1_en)
        self.reports[cycle + REPORT_DELAY] = report
        if events:
            self.events[cycle + REPORT_DELAY] = events
        self.seq_at[cycle + REPORT_DELAY] = self.next_seq

    def _tlp(self, tlp, active, report, events):
        good = tlp.crc == "good"
        if good and not tlp.flag:
            report["seen"] = 1
        if good:
            report["seen_maybe"] = 1
        if not active:
            tlp.outcome = "inactive"
            return
        behind = (self.next_seq - tlp.seq) % SEQ_MOD
        if tlp.flag and tlp.crc == "null":
            tlp.outcome = "nullified"
            report["err"] += 1 << (ERR_CNT_W * ERR_NULLIFIED)
        elif not good or tlp.flag:
            tlp.outcome = "bad"
            report["err"] += 1 << (ERR_CNT_W * ERR_BAD_TLP)
            events.append("nak")
        elif behind == 0:
            tlp.outcome = "accept"
            self.next_seq = (self.next_seq + 1) % SEQ_MOD
            events.append("accept")
        elif 1 <= behind <= DUP_WINDOW:
            tlp.outcome = "duplicate"
            report["err"] += 1 << (ERR_CNT_W * ERR_DUP_TLP)
            events.append("dup")
        else:
            tlp.outcome = "gap"
            report["err"] += 1 << (ERR_CNT_W * ERR_BAD_TLP)
            events.append("nak")

    def _dllp(self, packet, report, slot, vc1_en):
        if packet.bad or packet.flag:
            report["err"] += 1 << (ERR_CNT_W * ERR_BAD_DLLP)
            return
        fc = fc_fields(packet.words[0])
        if fc is not None:
            vc, kind, fc_type, hdr, data = fc
            if vc == 0 or (vc == 1 and vc1_en):
                report["fc"][vc][fc_type] = (kind, hdr, data)
                report["slots"][slot] = (vc, kind, fc_type, hdr, data)
            else:
                report["discard"] += 1
            return
        if packet.dllp is None:
            return
        dllp = packet.dllp
        if dllp.type in (DllpType.ACK, DllpType.NAK):
            was_nak = report["acknak"][0] if report["acknak"] else False
            report["acknak"] = (was_nak or dllp.type == DllpType.NAK, dllp.seq)

    # -------------------------------------------------------------------------
    # Output beats
    # -------------------------------------------------------------------------

    @staticmethod
    def _open_at_end(beats, index):
        for _, packet in beats[index].sops + _carried(beats, index):
            if packet.is_tlp and packet.end[0] > index:
                return True
        return False

    def _output_beat(self, beats, index):
        sops, eops = [], []
        owned = {}
        for packet in _tlps_touching(beats, index):
            first = packet.start[0] * BEAT_DWS + packet.start[1] + 1
            last = packet.end[0] * BEAT_DWS + packet.end[1] - 1
            if first // BEAT_DWS == index:
                sops.append(first % BEAT_DWS)
            if last // BEAT_DWS == index:
                eops.append((last % BEAT_DWS, packet.outcome == "accept", packet.header))
            for dw in range(max(first, index * BEAT_DWS), min(last, index * BEAT_DWS + BEAT_DWS - 1) + 1):
                owned[dw % BEAT_DWS] = beats[index].words[dw % BEAT_DWS]
        return {"sops": sorted(sops), "eops": sorted(eops, key=lambda item: item[0]), "owned": owned}


def fc_fields(first_dw):
    """VC, kind, type, header and data credits of a flow control DLLP, else None.

    The type byte of InitFC1, InitFC2 and UpdateFC is {kind, type, 0, VC ID}
    with kind 01, 11 or 10 and type 00, 01 or 10 (PCI Express Base
    Specification, Data Link Layer, DLLP formats). The fields are read from
    the four DLLP bytes as sent, byte 0 first.
    """
    body = [(first_dw >> (8 * i)) & 0xFF for i in range(4)]
    type_byte = body[0]
    kind = type_byte >> 6
    fc_type = (type_byte >> 4) & 0b11
    if kind == 0 or fc_type == 0b11 or type_byte & 0x08:
        return None
    hdr = ((body[1] & 0x3F) << 2) | (body[2] >> 6)
    data = ((body[2] & 0x0F) << 8) | body[3]
    return type_byte & 0x07, kind, fc_type, hdr, data


def _carried(beats, index):
    out = []
    for earlier in range(max(0, index - 40), index):
        for pos, packet in beats[earlier].sops:
            if packet.end[0] >= index:
                out.append((pos, packet))
    return out


def _tlps_touching(beats, index):
    found = {}
    for near in range(max(0, index - 40), min(len(beats), index + 2)):
        for _, packet in beats[near].sops:
            if not packet.is_tlp:
                continue
            first = packet.start[0] * BEAT_DWS + packet.start[1] + 1
            last = packet.end[0] * BEAT_DWS + packet.end[1] - 1
            if first // BEAT_DWS <= index <= last // BEAT_DWS:
                found[id(packet)] = packet
    return list(found.values())


# =============================================================================
# Ack and Nak requests
# =============================================================================

class AckNakModel:
    """Expected acknak_req_o per observed cycle, given the sent pulses driven.

    The specification loads the latency timer with ACK_LATENCY at the first
    accepted TLP and owes an Ack when it reaches zero. It does not fix whether
    the zero count and the request share a cycle, so the request may rise in
    cycle a+L or must be up by a+L+1, where a is the cycle in which the accept
    is observed.
    """

    def __init__(self, model):
        self.model = model
        self.ack_owed = False
        self.nak_owed = False
        self.nak_scheduled = False
        self.timer_start = None
        self.next_seq = 0

    def step(self, cycle, sent_last_cycle, active):
        """Advance to the state observed in cycle; returns (valid, nak, seq)."""
        if sent_last_cycle:
            self.ack_owed = self.nak_owed = False
            self.timer_start = None
        if not active:
            self.ack_owed = self.nak_owed = self.nak_scheduled = False
            self.timer_start = None
        for event in self.model.events.get(cycle, []):
            if event == "accept":
                self.nak_scheduled = False
                if self.timer_start is None:
                    self.timer_start = cycle
            elif event == "dup":
                self.ack_owed = True
            elif event == "nak" and not self.nak_scheduled:
                self.nak_owed = True
                self.nak_scheduled = True
        if cycle in self.model.seq_at:
            self.next_seq = self.model.seq_at[cycle]
        if not active:
            self.next_seq = 0
        if self.ack_owed or self.nak_owed:
            valid = 1
        elif self.timer_start is None:
            valid = 0
        elif cycle < self.timer_start + self.model.ack_latency:
            valid = 0
        elif cycle == self.timer_start + self.model.ack_latency:
            valid = None
        else:
            valid = 1
        return valid, int(self.nak_owed), (self.next_seq - 1) % SEQ_MOD
