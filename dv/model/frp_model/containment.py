# =============================================================================
# containment.py : containment sequencer and CTM_COUNT rules
# =============================================================================

from dataclasses import dataclass

SETTLE_CYCLES = 4
COUNT_MAX = 0xFFFF
END_MAX_CYCLES = 1024
OWED_MAX_BEATS = 1024
LATE_CYCLES = 10
LATE_CYCLES_64K = 12
LATE_MAX_CYCLES = 256 + LATE_CYCLES_64K

# a write of B beats taken in open cycle O, with the rest of the block drained:
# first W beat in O + 3, B in O + B + 6, contain_o low from O + B + 8
OPEN_FIRST_W = 3
OPEN_WRITE_B = 6
OPEN_WRITE_END = 8

IDLE, DRAIN, RELEASE = "IDLE", "DRAIN", "RELEASE"


@dataclass
class Step:
    active: bool       # containment active after the edge
    clear: bool        # the clear pulse after the edge
    clash: bool        # a release met a trigger during containment


class ContainmentModel:
    """Cycle model of containment entry, drain, release and the two counters.

    step() takes the inputs of one cycle and returns the state after the
    clock edge that ends it. A trigger in the cycle of a release during
    containment wins: the release, and every release written before it in
    that containment, is void, and only a later release ends it.
    """

    def __init__(self):
        self.state = IDLE
        self.settle = 0
        self.release = False
        self.manual = False
        self.entered = 0
        self.retriggered = 0
        self.clashes = 0

    @property
    def active(self):
        return self.state != IDLE

    def clear_counts(self):
        self.entered = 0
        self.retriggered = 0

    def step(self, trigger, release, drained, link_idle, auto_restart, count_clear=False):
        active = self.active
        clash = active and trigger and release
        clear = False

        if count_clear:
            self.clear_counts()
        elif trigger and not active:
            self.entered = min(self.entered + 1, COUNT_MAX)
        elif trigger:
            self.retriggered = min(self.retriggered + 1, COUNT_MAX)

        if self.state == IDLE:
            self.settle = 0
            self.release = False
            self.manual = False
            if trigger:
                self.state = DRAIN
        else:
            settled = self.settle == SETTLE_CYCLES
            quiet = drained and link_idle
            released = (release and not clash) or self.release
            if self.state == DRAIN:
                done = settled and quiet
                if done and not clash and ((auto_restart and not self.manual) or released):
                    self.state, clear = IDLE, True
                elif done:
                    self.state = RELEASE
                if not settled:
                    self.settle += 1
            elif quiet and not clash and released:
                self.state, clear = IDLE, True
            if clash:
                self.release = False
                self.manual = True
                self.clashes += 1
            elif release:
                self.release = True
            if clear:
                self.release = False
        return Step(self.active, clear, clash)


def bound_start(link_low_cycle, last_write_b_cycle=None, last_read_r_cycle=None):
    """T0, the latest of the first cycle with LinkUp sampled low in a
    containment, the B of the last inbound write issued on the AXI master and
    the last R beat taken of the last inbound read issued there. A cycle
    given as None did not occur in the containment.
    """
    return max(cycle for cycle in (link_low_cycle, last_write_b_cycle, last_read_r_cycle)
               if cycle is not None)


def owed_w_beats(writes, w_beats, t0):
    """W beats that the writes accepted before cycle t0 still owe at t0.

    writes holds (AW cycle, beats) of every write in acceptance order and
    w_beats the cycle of every W handshake. W beats follow AW order, so the
    first beats taken belong to the first writes, whether or not a beat was
    taken ahead of its address.
    """
    accepted = sum(beats for cycle, beats in writes if cycle < t0)
    taken = sum(1 for cycle in w_beats if cycle < t0)
    return max(0, accepted - taken)


def end_deadline(t0, owed_beats=0, late_cycles=0):
    """Latest first cycle with contain_o low that the bound allows.

    The bound counts from T0 (bound_start), adds one cycle for each W beat
    owed at T0 (owed_w_beats) and the late term of the requests of the last
    open cycle in or after T0 (late_term). It holds with AUTO_RESTART set, no
    release clash, every R and B beat taken on the AXI slave and the W offer
    of w_offer_gaps kept, whatever addresses the fabric offers.
    """
    return t0 + END_MAX_CYCLES + owed_beats + late_cycles


def late_term(handshakes, t0):
    """Cycles that the requests of the last open cycle in or after T0 add to the bound.

    handshakes holds (cycle, beats, crosses_64k) of every AW and AR
    handshake of the containment. The last cycle in or after t0 with a
    handshake counts, with the longest burst taken in it, and a burst across
    a 64 KiB boundary adds two more cycles.
    """
    late = [(cycle, beats, crosses) for cycle, beats, crosses in handshakes if cycle >= t0]
    if not late:
        return 0
    last = max(cycle for cycle, _, _ in late)
    return max(beats + (LATE_CYCLES_64K if crosses else LATE_CYCLES)
               for cycle, beats, crosses in late if cycle == last)


def crosses_64k(address, beats, size):
    """An INCR burst that runs over a 64 KiB boundary."""
    return address >> 16 != (address + (beats << size) - 1) >> 16


def w_offer_gaps(writes, w_beats, wvalid, first, last):
    """Cycles from first to last that break the W offer of the bound.

    writes holds (AW cycle, beats, open) of every write in acceptance order,
    open telling whether its AW was taken in an open cycle of a containment,
    w_beats the cycle of every W handshake and wvalid(cycle) the WVALID
    level. A cycle is a gap when WVALID is low while beats are owed, unless
    the oldest write still owing was taken in an open cycle O and the cycle
    is O + 2 or earlier.
    """
    w_sorted = sorted(w_beats)
    gaps = []
    taken = 0
    accepted = 0
    index = 0
    for cycle in range(first, last + 1):
        while taken < len(w_sorted) and w_sorted[taken] < cycle:
            taken += 1
        while index < len(writes) and writes[index][0] < cycle:
            accepted += writes[index][1]
            index += 1
        if wvalid(cycle) or accepted <= taken:
            continue

        # oldest write with beats still owed
        covered = 0
        for aw_cycle, beats, open_cycle in writes[:index]:
            covered += beats
            if covered > taken:
                break
        if open_cycle and cycle <= aw_cycle + OPEN_FIRST_W - 1:
            continue
        gaps.append(cycle)
    return gaps
