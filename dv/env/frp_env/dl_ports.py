# =============================================================================
# dl_ports.py : LPHY port monitor feeding the DLLP schedule model
# =============================================================================

from . import crc
from .lphy import BEAT_DWS, POS_W, SLOTS

# flow control DLLP type bytes with the VC ID cleared
FC_TYPE_BYTES = {0x40: "InitFC1", 0x50: "InitFC1", 0x60: "InitFC1",
                 0xC0: "InitFC2", 0xD0: "InitFC2", 0xE0: "InitFC2",
                 0x80: "UpdateFC", 0x90: "UpdateFC", 0xA0: "UpdateFC"}


class DlPortMonitor:
    """Rebuilds received TLPs and transmitted starts for the schedule model.

    Each received TLP goes to the model at the edge that samples its end,
    and each taken transmit beat with the first DW of every packet
    that starts in it.
    """

    def __init__(self, schedule):
        self.schedule = schedule
        self.open = None
        self.open_dllp = False
        self.beats = []

    # -------------------------------------------------------------------------
    # Receive
    # -------------------------------------------------------------------------

    def rx_beat(self, edge, beat):
        starts = list(beat.sop)
        ends = list(beat.eop)

        # continuation of the packet open across the beat boundary
        if self.open is not None:
            if ends and (not starts or ends[0][0] < starts[0][0]):
                end, err = ends.pop(0)
                self.open.extend(beat.dws[:end + 1])
                self._ended(edge, err)
            else:
                self.open.extend(beat.dws)
                return

        for index, (start, is_dllp) in enumerate(starts):
            following = starts[index + 1][0] if index + 1 < len(starts) else BEAT_DWS
            self.open = list(beat.dws[start:])
            self.open_dllp = is_dllp
            if ends and start <= ends[0][0] < following:
                end, err = ends.pop(0)
                self.open = list(beat.dws[start:end + 1])
                self._ended(edge, err)

    def _ended(self, edge, err):
        words = self.open
        self.open = None
        if self.open_dllp:
            return
        frame = b"".join(word.to_bytes(4, "little") for word in words)
        self.schedule.tlp_end(edge, frame, err)

    # -------------------------------------------------------------------------
    # Transmit
    # -------------------------------------------------------------------------

    def tx_edge(self, edge, ready, taken):
        self.schedule.edge(edge, bool(ready))
        if taken is None:
            return
        data, sop, sop_pos, sop_dllp, _, _ = taken
        starts = []
        for slot in range(SLOTS):
            if not (sop >> slot) & 1:
                break
            position = (sop_pos >> (POS_W * slot)) & (BEAT_DWS - 1)
            first = (data >> (32 * position)) & 0xFFFF_FFFF
            starts.append((position, bool((sop_dllp >> slot) & 1), first))
        self.beats.append((edge, starts))
        self.schedule.beat(edge, starts)


class VcPortMonitor:
    """TLP starts on the transmit port and TLP ends on the receive port, with their TC.

    tx holds (edge, header DW0) of every TLP start taken by the LPHY, with
    header byte 0 in bits [7:0], and rx (edge, header) of every TLP end the
    block samples, with the first 16 header bytes. rx_fc holds (edge, kind,
    VC ID) of every flow control DLLP with a good CRC that the block samples.
    """

    def __init__(self):
        self.tx = []
        self.rx = []
        self.rx_fc = []
        self.open = None
        self.open_dllp = False
        self.tx_pending = None

    def rx_beat(self, edge, beat):
        starts = list(beat.sop)
        ends = list(beat.eop)
        if self.open is not None:
            if ends and (not starts or ends[0][0] < starts[0][0]):
                end, _ = ends.pop(0)
                self.open.extend(beat.dws[:end + 1])
                self._ended(edge)
            else:
                self.open.extend(beat.dws)
                return
        for index, (start, is_dllp) in enumerate(starts):
            following = starts[index + 1][0] if index + 1 < len(starts) else BEAT_DWS
            self.open = list(beat.dws[start:])
            self.open_dllp = is_dllp
            if ends and start <= ends[0][0] < following:
                end, _ = ends.pop(0)
                self.open = list(beat.dws[start:end + 1])
                self._ended(edge)

    def _ended(self, edge):
        words = self.open
        self.open = None
        if self.open_dllp:
            frame = b"".join(word.to_bytes(4, "little") for word in words)
            kind = FC_TYPE_BYTES.get(frame[0] & 0xF8) if frame else None
            if kind is not None and crc.dllp_ok(frame):
                self.rx_fc.append((edge, kind, frame[0] & 0x07))
            return
        if len(words) < 4:
            return
        header = b"".join(word.to_bytes(4, "little") for word in words[1:5])
        self.rx.append((edge, header))

    def tx_edge(self, edge, ready, taken):
        if taken is None:
            return
        data, sop, sop_pos, sop_dllp, _, _ = taken
        if self.tx_pending is not None:
            self.tx.append((self.tx_pending, data & 0xFFFF_FFFF))
            self.tx_pending = None
        for slot in range(SLOTS):
            if not (sop >> slot) & 1:
                break
            if (sop_dllp >> slot) & 1:
                continue
            position = (sop_pos >> (POS_W * slot)) & (BEAT_DWS - 1)
            if position == BEAT_DWS - 1:
                self.tx_pending = edge
            else:
                self.tx.append((edge, (data >> (32 * (position + 1))) & 0xFFFF_FFFF))


def header_tc(dw0):
    """TC of a header DW0 taken with header byte 0 in bits [7:0]."""
    return (dw0 >> 12) & 0x7


def header_kind(dw0):
    """Fmt and Type of a header DW0 taken with header byte 0 in bits [7:0]."""
    return (dw0 >> 5) & 0x7, dw0 & 0x1F
