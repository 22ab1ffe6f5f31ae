# =============================================================================
# dl_transmit.py : owed Acks, Naks and UpdateFCs at the LPHY
# =============================================================================

import collections

from . import tlp as tlpmod
from .config import FC_CPL, FC_NP, FC_P, updfc_interval_cycles
from .credits import DATA_MOD, HDR_MOD
from .dl_receive import SEQ_MOD, DlReceiveModel

ACK, NAK, INITFC, UPDATEFC, TLP, OTHER = "Ack", "Nak", "InitFC", "UpdateFC", "TLP", "other"
RETURN = "UpdateFC after a credit return"
NEW_TLP, REPLAYED_TLP = "new TLP", "replayed TLP"
FC_NAMES = ("P", "NP", "Cpl")

ACK_CODE = 0x00
NAK_CODE = 0x10
INITFC_CODES = (0x40, 0x50, 0x60, 0xC0, 0xD0, 0xE0)
UPDATEFC_CODES = (0x80, 0x90, 0xA0)

# Longest waits, ready cycles
NAK_BOUND = 104
RETURN_BOUND = 147

# Receive beat to the sequence check, and the check to the Ack or Nak offer
CHECK_DELAY = 4
ACK_OFFER_DELAY = 3
NAK_OFFER_DELAY = 2


def ack_bound(ack_latency):
    return max(ack_latency + 58, 104)


def repeat_bound(updfc_interval):
    return updfc_interval_cycles(updfc_interval) + 145


def seq_after(a, b):
    return 0 < (a - b) % SEQ_MOD < SEQ_MOD // 2


def not_behind(value, floor, mod):
    return (value - floor) % mod < mod // 2


def classify(is_dllp, first):
    """Kind and value of a packet from its first DW as the LPHY carries it.

    The value is the sequence number of a TLP, Ack or Nak, (type, HdrFC,
    DataFC) of a flow control DLLP and the type code of any other DLLP.
    """
    if not is_dllp:
        return TLP, ((first & 0x0F) << 8) | ((first >> 8) & 0xFF)
    word = int.from_bytes(first.to_bytes(4, "little"), "big")
    code = word >> 24
    if code in (ACK_CODE, NAK_CODE):
        return (ACK if code == ACK_CODE else NAK), word & 0xFFF
    fields = ((word >> 14) & 0xFF, word & 0xFFF)
    if code & 0xF8 in INITFC_CODES:
        return INITFC, (INITFC_CODES.index(code & 0xF8) % 3,) + fields
    if code & 0xF8 in UPDATEFC_CODES:
        return UPDATEFC, (UPDATEFC_CODES.index(code & 0xF8),) + fields
    return OTHER, code


def tlp_credits(raw):
    """Flow control type, header and data credits of a received TLP."""
    head = tlpmod.decode(raw)
    data = (head.dw_length + 3) // 4 if head.has_data else 0
    if head.is_cpl:
        return FC_CPL, 1, data
    return (FC_P if head.is_posted else FC_NP), 1, data


class Owed:
    __slots__ = ("what", "edge", "value", "late")

    def __init__(self, what, edge, value=None):
        self.what = what
        self.edge = edge
        self.value = value
        self.late = False


# =============================================================================
# Schedule
# =============================================================================

class DllpSchedule:
    """When Acks, Naks and UpdateFCs are owed, and whether each went out in time.

    Received TLPs come in at the edge that samples their end, transmit beats
    at the edge that takes them, and posted writes at the edge of their last
    strobed byte on the AXI master, which comes after the credit return.
    Waits count the edges in which the LPHY is ready after the owing edge.
    """

    def __init__(self, ack_latency, updfc_interval, advertised):
        self.ack_latency = ack_latency
        self.bounds = {ACK: ack_bound(ack_latency), NAK: NAK_BOUND,
                       UPDATEFC: repeat_bound(updfc_interval), RETURN: RETURN_BOUND}
        self.receive = DlReceiveModel()
        self.nak_scheduled = False
        self.active = False

        # ready edges up to each edge
        self.ready_upto = {}
        self.ready_total = 0
        self.last_edge = None

        # values of NEXT_RCV_SEQ - 1, (edge, value)
        self.acked_values = collections.deque([(0, SEQ_MOD - 1)])
        self.last_acknak = None

        # owed DLLPs
        self.owed = {ACK: collections.deque(), NAK: collections.deque(),
                     UPDATEFC: {}, RETURN: {FC_P: collections.deque(), FC_NP: collections.deque()}}
        self.last_duplicate = None
        self.acknak_edges = collections.deque([None, None], maxlen=2)
        self.highest_sent = None

        # credits of this side: advertised, received and returned per type
        self.initial = {fc_type: advertised[fc_type] for fc_type in (FC_P, FC_NP)}
        self.received = {fc_type: [0, 0] for fc_type in (FC_P, FC_NP)}
        self.returned = {fc_type: [0, 0] for fc_type in (FC_P, FC_NP)}
        self.last_update = {}
        self.unwritten = collections.deque()

        self.waits = {ACK: [], NAK: [], UPDATEFC: [], RETURN: []}
        self.gaps = []
        self.counts = collections.Counter()
        self.errors = []

    def error(self, edge, text):
        self.errors.append(f"edge {edge}: {text}")

    def wait(self, since, edge):
        return self.ready_upto[edge] - self.ready_upto.get(since, 0)

    def dl_active(self, edge):
        self.active = True
        self.counts["DL_Active at"] = edge

    # -------------------------------------------------------------------------
    # Receive
    # -------------------------------------------------------------------------

    def tlp_end(self, edge, frame, err):
        outcome = self.receive.tlp(frame, err)
        self.counts[f"rx {outcome}"] += 1
        if outcome == "accepted":
            self.nak_scheduled = False
            value = (self.receive.next_rcv_seq - 1) % SEQ_MOD
            self.acked_values.append((edge, value))
            self.owed[ACK].append(Owed(ACK, edge, value))
            self._received(frame[4:-4])
        elif outcome == "duplicate":
            self.last_duplicate = edge
        elif outcome in ("bad", "ahead") and not self.nak_scheduled:
            self.nak_scheduled = True
            self.owed[NAK].append(Owed(NAK, edge))

    def _received(self, raw):
        fc_type, header, data = tlp_credits(raw)
        if fc_type not in self.received:
            return
        count = self.received[fc_type]
        count[0] += header
        count[1] += data
        if fc_type == FC_P:
            head = tlpmod.decode(raw)
            last = max(address for address, _ in tlpmod.enabled_bytes(head))
            self.unwritten.append((last, header, data))

    def posted_written(self, edge, pairs):
        """An AXI master write burst; one that ends a received TLP returns its credits."""
        if not pairs or not self.unwritten:
            return
        last, header, data = self.unwritten[0]
        if max(address for address, _ in pairs) != last:
            return
        self.unwritten.popleft()
        count = self.returned[FC_P]
        count[0] += header
        count[1] += data
        self.owed[RETURN][FC_P].append(Owed(RETURN, edge, tuple(count)))

    # -------------------------------------------------------------------------
    # Edges and late DLLPs
    # -------------------------------------------------------------------------

    def edge(self, edge, ready):
        if self.last_edge is not None and edge != self.last_edge + 1:
            self.error(edge, f"edges skipped after {self.last_edge}")
        self.last_edge = edge
        self.ready_total += int(ready)
        self.ready_upto[edge] = self.ready_total
        for item in self._pending():
            if not item.late and self.wait(item.edge, edge) > self.bounds[item.what]:
                item.late = True
                self.counts[f"late {item.what}"] += 1
                self.error(edge, f"{item.what} owed since edge {item.edge}"
                                 f"{'' if item.value is None else f' ({item.value})'} "
                                 f"not taken within {self.bounds[item.what]} ready cycles")

    def _pending(self, kinds=(ACK, NAK, UPDATEFC, RETURN)):
        for kind in kinds:
            if kind == UPDATEFC:
                yield from self.owed[kind].values()
            elif kind == RETURN:
                for queue in self.owed[kind].values():
                    yield from queue
            else:
                yield from self.owed[kind]

    def late(self, kinds):
        return any(item.late for item in self._pending(kinds))

    # -------------------------------------------------------------------------
    # Transmit
    # -------------------------------------------------------------------------

    def beat(self, edge, starts):
        # A DLLP found late at this edge was due beyond its bound in an earlier beat.
        late_acknak = self.late((ACK, NAK))
        late_fc = self.late((UPDATEFC, RETURN))
        for position, is_dllp, first in starts:
            kind, value = classify(is_dllp, first)
            self.counts[kind] += 1
            if kind in (ACK, NAK):
                self._acknak(edge, kind, value)
            elif kind == UPDATEFC:
                if late_acknak:
                    self.error(edge, f"UpdateFC at DW {position} taken after an owed Ack or Nak "
                                     f"was due beyond its bound")
                self._updatefc(edge, *value)
            elif kind == TLP:
                new = self.highest_sent is None or seq_after(value, self.highest_sent)
                if new:
                    self.highest_sent = value
                self.counts[NEW_TLP if new else REPLAYED_TLP] += 1
                if new and late_acknak:
                    self.error(edge, f"new TLP {value} at DW {position} taken after an owed "
                                     f"Ack or Nak was due beyond its bound")
                if late_fc:
                    self.error(edge, f"TLP {value} at DW {position} taken after an owed "
                                     f"UpdateFC was due beyond its bound")
            elif kind == OTHER:
                self.error(edge, f"DLLP type {value:#04x} at DW {position}")

    def _acknak(self, edge, kind, seq):
        if not self.active:
            self.error(edge, f"{kind} {seq} before DL_Active")
            return

        # The value is one that NEXT_RCV_SEQ - 1 held before this edge, and
        # never behind the value of the previous Ack or Nak.
        if seq not in (value for at, value in self.acked_values if at < edge):
            self.error(edge, f"{kind} names {seq}, which NEXT_RCV_SEQ - 1 has not held")
        elif self.last_acknak is not None and seq_after(self.last_acknak, seq):
            self.error(edge, f"{kind} names {seq}, behind the previous {self.last_acknak}")
        self.last_acknak = seq
        while len(self.acked_values) > 1 and seq_after(seq, self.acked_values[1][1]):
            self.acked_values.popleft()

        # An Ack of accepted TLPs alone waits for the AckNak latency timer,
        # which starts when the first TLP it covers is accepted. A duplicate
        # since the Ack or Nak before the last one can owe an Ack at once.
        owed = self.owed[ACK]
        covered = 0
        while covered < len(owed) and owed[covered].edge < edge \
                and not seq_after(owed[covered].value, seq):
            covered += 1
        duplicate = self.last_duplicate is not None and (
            self.acknak_edges[0] is None or self.last_duplicate > self.acknak_edges[0])
        self.acknak_edges.append(edge)
        if kind == ACK:
            earliest = CHECK_DELAY + self.ack_latency + ACK_OFFER_DELAY
            if covered:
                gap = edge - owed[0].edge
                self.gaps.append(gap)
                if gap < earliest and not duplicate:
                    self.error(edge, f"Ack {seq} {gap} cycles after the end of TLP "
                                     f"{owed[0].value}, before the AckNak latency timer "
                                     f"let it go ({earliest} cycles)")
            elif not duplicate:
                self.counts["Ack with nothing owed"] += 1
        for _ in range(covered):
            self.waits[ACK].append(self.wait(owed.popleft().edge, edge))

        if kind == NAK:
            naks = self.owed[NAK]
            if naks and naks[0].edge + CHECK_DELAY + NAK_OFFER_DELAY <= edge:
                self.waits[NAK].append(self.wait(naks.popleft().edge, edge))
            else:
                self.error(edge, f"Nak {seq} with no Nak owed")

    def _updatefc(self, edge, fc_type, header, data):
        self._check_updatefc(edge, fc_type, f"UpdateFC-{FC_NAMES[fc_type]}", header, data)

    def _check_updatefc(self, edge, key, name, header, data):
        """One UpdateFC against the flow control state kept under key."""
        if not self.active:
            return
        if key not in self.initial:
            self.error(edge, f"{name} sent, although completion credits are infinite")
            return

        # repeat of the type
        previous = self.owed[UPDATEFC].get(key)
        if previous is not None:
            self.waits[UPDATEFC].append(self.wait(previous.edge, edge))
        self.owed[UPDATEFC][key] = Owed(UPDATEFC, edge, name)

        # never more than received, never back
        initial = self.initial[key]
        received = self.received[key]
        for index, value, mod in ((0, header, HDR_MOD), (1, data, DATA_MOD)):
            field = ("HdrFC", "DataFC")[index]
            most = (initial[index] + received[index]) % mod
            if not not_behind(most, value, mod):
                self.error(edge, f"{name} {field} {value} above the {most} that the TLPs "
                                 f"received so far can free")
            floor = self.last_update.get(key, initial)[index]
            if not not_behind(value, floor, mod):
                self.error(edge, f"{name} {field} {value} behind the earlier {floor}")
        self.last_update[key] = (header, data)

        # returns that this UpdateFC carries
        returns = self.owed[RETURN].get(key, ())
        while returns:
            target = returns[0]
            wanted = [(initial[index] + target.value[index]) % mod
                      for index, mod in ((0, HDR_MOD), (1, DATA_MOD))]
            if not (not_behind(header, wanted[0], HDR_MOD) and not_behind(data, wanted[1], DATA_MOD)):
                break
            self.waits[RETURN].append(self.wait(returns.popleft().edge, edge))

    # -------------------------------------------------------------------------
    # End
    # -------------------------------------------------------------------------

    def finish(self, edge):
        """Every accepted TLP acknowledged, every owed Nak sent, every write seen."""
        for kind in (ACK, NAK):
            for item in self.owed[kind]:
                if not item.late:
                    self.error(edge, f"{kind} owed since edge {item.edge} never taken")
        if self.unwritten:
            self.error(edge, f"{len(self.unwritten)} received posted TLPs never seen whole "
                             f"on the AXI master, so their credit returns went unchecked")
        return self.errors

    def largest(self, kind):
        return max(self.waits[kind], default=None)
