# =============================================================================
# tx_model.py : replay port model and LPHY transmit beat parser
# =============================================================================

from dl_packets import BEAT_DWS, MASK32, SEQ_MOD, framed_tlp, lcrc, parse_dllp, seq_of_dw

SLOTS = 4

# InitFC values of this side, per VC and type (header credits, data credits),
# from the advertised credits of the Interface Specification: VC0 64 PH, 1024
# PD, 64 NPH and 64 NPD, VC1 32 PH, 512 PD, 32 NPH and 32 NPD, completions
# infinite on both
ADVERTISED = {0: {0: (64, 1024), 1: (64, 64), 2: (0, 0)},
              1: {0: (32, 512), 1: (32, 32), 2: (0, 0)}}


# =============================================================================
# Aligned stream beats
# =============================================================================

def aligned_beats(dws):
    """Split DWs into tx_tlp beats: (words, sop, eop, eop_pos)."""
    beats = []
    for first in range(0, len(dws), BEAT_DWS):
        words = dws[first:first + BEAT_DWS]
        last = first + BEAT_DWS >= len(dws)
        beats.append((words, first == 0, last, (len(words) - 1) if last else 0))
    return beats


def beat_fields(words, sop, eop, eop_pos):
    data = 0
    for i, dw in enumerate(words):
        data |= (dw & MASK32) << (32 * i)
    return {"data": data, "sop": int(sop), "eop": int(eop), "eop_pos": eop_pos}


# =============================================================================
# Replay unit stand-in
# =============================================================================

class ReplayModel:
    """Takes the store stream and offers stored TLPs back on request.

    store_ready only falls between TLPs, as the replay unit keeps it high for
    every beat of a TLP once the first beat was taken.
    """

    def __init__(self, rng, capacity=64, ready_chance=1.0):
        self.rng = rng
        self.capacity = capacity
        self.ready_chance = ready_chance
        self.stored = []
        self.current = None
        self.ready = 1
        self.queue = []
        self.active = False
        self.offer = None
        self.history = []

    def store_ready(self):
        if self.current is not None:
            self.ready = 1
        else:
            self.ready = int(len(self.stored) < self.capacity and self.rng.random() < self.ready_chance)
        return self.ready

    def take_store(self, beat, cycle, errors):
        words = [(beat["data"] >> (32 * i)) & MASK32 for i in range(BEAT_DWS)]
        if beat["sop"]:
            if self.current is not None:
                errors.append(f"cycle {cycle}: store sop inside a TLP")
            self.current = {"dws": [], "cycle": cycle}
        elif self.current is None:
            errors.append(f"cycle {cycle}: store beat outside a TLP")
            return
        if beat["eop"]:
            self.current["dws"] += words[:beat["eop_pos"] + 1]
            stored = self.current
            stored["seq"] = seq_of_dw(stored["dws"][0])
            self.stored.append(stored)
            self.history.append(stored)
            self.current = None
        else:
            self.current["dws"] += words

    def purge(self, count):
        del self.stored[:count]

    def start(self):
        """Replay every stored TLP, oldest first."""
        self.active = True
        self.snapshot = [item["seq"] for item in self.stored]
        self.queue = [beat for item in self.stored for beat in aligned_beats(item["dws"])]
        self.offer = None

    def replay_beat(self):
        if not self.active:
            return None
        if self.offer is None and self.queue:
            self.offer = self.queue.pop(0)
        return self.offer

    def took_replay(self):
        self.offer = None
        if not self.queue:
            self.active = False


# =============================================================================
# LPHY output parser
# =============================================================================

class LphyParser:
    """Rebuilds packets from transmitted beats and checks the packing rules."""

    def __init__(self, errors):
        self.errors = errors
        self.open = None
        self.packets = []

    def beat(self, cycle, data, sop, sop_pos, sop_dllp, eop, eop_pos):
        words = [(data >> (32 * i)) & MASK32 for i in range(BEAT_DWS)]
        starts = [((sop_pos >> (5 * i)) & 31, (sop_dllp >> i) & 1) for i in range(SLOTS) if sop >> i & 1]
        ends = [(eop_pos >> (5 * i)) & 31 for i in range(SLOTS) if eop >> i & 1]
        if sop != (1 << len(starts)) - 1 or eop != (1 << len(ends)) - 1:
            self.errors.append(f"cycle {cycle}: markers not packed from slot 0 (sop {sop:04b} eop {eop:04b})")
            return
        if [s[0] for s in starts] != sorted(s[0] for s in starts) or ends != sorted(ends):
            self.errors.append(f"cycle {cycle}: markers not sorted by position")
            return
        position = 0
        if self.open is not None:
            if not ends or (starts and starts[0][0] <= ends[0]):
                if starts:
                    self.errors.append(f"cycle {cycle}: start inside an open packet")
                    return
                self.open["dws"] += words
                return
            end = ends.pop(0)
            self.open["dws"] += words[:end + 1]
            self.open["end_cycle"] = cycle
            self._close(self.open)
            self.open = None
            position = end + 1
        first = True
        for start, is_dllp in starts:
            if not first and start != position:
                self.errors.append(f"cycle {cycle}: idle DWs between packets (start at {start}, "
                                   f"previous end at {position - 1})")
            first = False
            packet = {"dllp": bool(is_dllp), "cycle": cycle, "start": start, "dws": []}
            if ends and ends[0] >= start:
                end = ends.pop(0)
                packet["dws"] = words[start:end + 1]
                packet["end_cycle"] = cycle
                self._close(packet)
                position = end + 1
            else:
                packet["dws"] = words[start:]
                self.open = packet
                position = BEAT_DWS
        if ends:
            self.errors.append(f"cycle {cycle}: end marker with no packet open at {ends}")

    def _close(self, packet):
        dws = packet["dws"]
        if packet["dllp"]:
            if len(dws) != 2:
                self.errors.append(f"cycle {packet['cycle']}: DLLP of {len(dws)} DWs")
                return
            try:
                packet["value"] = parse_dllp(dws)
            except Exception as exc:  # unpack_crc raises on a bad CRC
                self.errors.append(f"cycle {packet['cycle']}: DLLP {[hex(d) for d in dws]} rejected: {exc}")
                return
        else:
            if len(dws) < 5:
                self.errors.append(f"cycle {packet['cycle']}: TLP of {len(dws)} DWs")
                return
            seq = seq_of_dw(dws[0])
            if dws[0] & 0xFFFF00F0:
                self.errors.append(f"cycle {packet['cycle']}: sequence DW {dws[0]:#010x} has reserved bits set")
            if lcrc(seq, dws[1:-1]) != dws[-1]:
                self.errors.append(f"cycle {packet['cycle']}: TLP seq {seq} LCRC {dws[-1]:#010x}, "
                                   f"expected {lcrc(seq, dws[1:-1]):#010x}")
            packet["seq"] = seq
            packet["body"] = dws[1:-1]
        self.packets.append(packet)


def expected_framing(index, body):
    seq = index % SEQ_MOD
    return framed_tlp(seq, body)

