# =============================================================================
# lphy.py : logical PHY model, beats, LinkUp and recovery
# =============================================================================

import collections
import random

BEAT_DWS = 32
SLOTS = 4
POS_W = 5
LINK_RATE = 0.684

TLP = "tlp"
DLLP = "dllp"

COVER_POINTS = (
    "rx_beat_four_starts",
    "rx_beat_four_ends",
    "rx_packet_crosses_beat",
    "tx_beat_four_starts",
    "tx_beat_four_ends",
    "tx_packet_crosses_beat",
    "retrain_request",
    "link_disable",
    "link_down_block_inactive",
    "link_down_block_dl_active",
    "link_down_block_containment",
    "link_down_mid_rx_packet",
    "link_down_mid_tx_packet",
)


# =============================================================================
# Packets and beats
# =============================================================================

class Packet:
    """A framed packet: TLP (sequence DW, TLP, LCRC) or DLLP (two DWs)."""

    __slots__ = ("kind", "data", "err", "note")

    def __init__(self, kind, data, err=False, note=None):
        if len(data) % 4:
            raise ValueError("packets are whole DWs")
        self.kind = kind
        self.data = bytes(data)
        self.err = err
        self.note = note

    @property
    def dws(self):
        return len(self.data) // 4

    def __repr__(self):
        return f"Packet({self.kind}, {self.dws} DW, err={self.err}, {self.data[:8].hex()})"


class Beat:
    __slots__ = ("dws", "sop", "eop")

    def __init__(self):
        self.dws = [0] * BEAT_DWS
        self.sop = []  # (pos, is_dllp)
        self.eop = []  # (pos, err)

    def data_int(self):
        value = 0
        for k in range(BEAT_DWS - 1, -1, -1):
            value = (value << 32) | self.dws[k]
        return value

    @staticmethod
    def slots(marks):
        valid = 0
        pos = 0
        flag = 0
        for i, (p, f) in enumerate(marks):
            valid |= 1 << i
            pos |= p << (POS_W * i)
            flag |= int(bool(f)) << i
        return valid, pos, flag


def read_data(handle):
    """Integer value of a data bus, with X and Z bits read as zero."""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        text = str(value).lower()
        return int("".join("1" if c in "1h" else "0" for c in text), 2)


def read_control(handle, faults, where):
    """Integer value of a control output; an unknown bit is a fault."""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        if faults is not None:
            faults.append(f"{where}: {handle._name} is {value}")
        return read_data(handle)


def dws_of(data):
    return [int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(len(data) // 4)]


# =============================================================================
# Packer, model to block
# =============================================================================

class BeatPacker:
    """Packs packets back to back into beats, four starts and ends at most."""

    def __init__(self):
        self.rest = None
        self.rest_err = False

    def clear(self):
        self.rest = None

    def busy(self):
        return self.rest is not None

    def next_beat(self, pull):
        beat = Beat()
        pos = 0

        # continuation
        if self.rest is not None:
            take = self.rest[:BEAT_DWS]
            beat.dws[:len(take)] = take
            pos = len(take)
            if len(self.rest) <= BEAT_DWS:
                beat.eop.append((pos - 1, self.rest_err))
                self.rest = None
            else:
                self.rest = self.rest[BEAT_DWS:]
                return beat

        # new packets
        while pos < BEAT_DWS and len(beat.sop) < SLOTS and len(beat.eop) < SLOTS:
            packet = pull()
            if packet is None:
                break
            words = dws_of(packet.data)
            beat.sop.append((pos, packet.kind == DLLP))
            room = BEAT_DWS - pos
            if len(words) <= room:
                beat.dws[pos:pos + len(words)] = words
                pos += len(words)
                beat.eop.append((pos - 1, packet.err))
            else:
                beat.dws[pos:] = words[:room]
                self.rest = words[room:]
                self.rest_err = packet.err
                pos = BEAT_DWS

        if pos == 0:
            return None
        return beat


# =============================================================================
# Unpacker, block to model
# =============================================================================

class BeatUnpacker:
    """Rebuilds packets from transmit beats and records framing faults."""

    def __init__(self):
        self.cur = None
        self.cur_dllp = False
        self.faults = []

    def clear(self):
        self.cur = None

    def fault(self, cycle, text):
        self.faults.append(f"cycle {cycle}: {text}")

    def unpack(self, cycle, data, sop, sop_pos, sop_dllp, eop, eop_pos):
        words = [(data >> (32 * k)) & 0xFFFFFFFF for k in range(BEAT_DWS)]
        starts = []
        ends = []
        seen_gap = False
        for i in range(SLOTS):
            if (sop >> i) & 1:
                if seen_gap:
                    self.fault(cycle, "start markers not packed from slot 0")
                starts.append(((sop_pos >> (POS_W * i)) & 31, bool((sop_dllp >> i) & 1)))
            else:
                seen_gap = True
        seen_gap = False
        for i in range(SLOTS):
            if (eop >> i) & 1:
                if seen_gap:
                    self.fault(cycle, "end markers not packed from slot 0")
                ends.append((eop_pos >> (POS_W * i)) & 31)
            else:
                seen_gap = True
        if [p for p, _ in starts] != sorted({p for p, _ in starts}):
            self.fault(cycle, "start markers not sorted")
        if ends != sorted(set(ends)):
            self.fault(cycle, "end markers not sorted")

        packets = []
        ends_left = list(ends)
        if self.cur is not None:
            limit = starts[0][0] if starts else BEAT_DWS
            if ends_left and ends_left[0] < limit:
                end = ends_left.pop(0)
                self.cur.extend(words[:end + 1])
                packets.append(self._emit(cycle))
            else:
                if starts:
                    self.fault(cycle, "packet started while another was open")
                    self.cur = None
                else:
                    self.cur.extend(words)
                    return packets
        elif ends_left and (not starts or ends_left[0] < starts[0][0]):
            self.fault(cycle, f"end at DW {ends_left[0]} with no open packet")
            ends_left.pop(0)

        for n, (start, is_dllp) in enumerate(starts):
            nxt = starts[n + 1][0] if n + 1 < len(starts) else BEAT_DWS
            if ends_left and start <= ends_left[0] < nxt:
                end = ends_left.pop(0)
                self.cur = words[start:end + 1]
                self.cur_dllp = is_dllp
                packets.append(self._emit(cycle))
            elif n + 1 < len(starts):
                self.fault(cycle, f"start at DW {start} has no end before the next start")
            else:
                self.cur = words[start:]
                self.cur_dllp = is_dllp
        if ends_left:
            self.fault(cycle, f"unmatched end markers {ends_left}")
        return [p for p in packets if p is not None]

    def _emit(self, cycle):
        data = b"".join(w.to_bytes(4, "little") for w in self.cur)
        kind = DLLP if self.cur_dllp else TLP
        self.cur = None
        if kind == DLLP and len(data) != 8:
            self.fault(cycle, f"DLLP of {len(data) // 4} DWs")
        if kind == TLP and len(data) < 16:
            self.fault(cycle, f"TLP frame of {len(data) // 4} DWs")
        return Packet(kind, data)


# =============================================================================
# LPHY model
# =============================================================================

class LphyModel:
    """Drives the receive side, accepts transmit beats and runs LinkUp.

    The partner is the packet source and sink: pull_tx() returns its next
    packet or None, receive(packet) takes one from the block, and
    link_changed(up) follows LinkUp.
    """

    def __init__(self, dut, partner, seed=1, rx_rate=LINK_RATE, tx_rate=LINK_RATE,
                 up_delay=(20, 200), down_delay=(20, 200), recovery_cycles=(64, 64)):
        self.dut = dut
        self.partner = partner
        self.rng = random.Random(seed)
        self.rx_rate = rx_rate
        self.tx_rate = tx_rate
        self.up_delay = up_delay
        self.down_delay = down_delay
        self.recovery_cycles = recovery_cycles
        self.packer = BeatPacker()
        self.unpacker = BeatUnpacker()

        self.cycle = 0
        self.link_up = False
        self.recovery = 0
        self.credit = 0.0
        self.ready = 0
        self.up_at = None
        self.down_at = None
        self.forced_down = 0
        self.hold_down = False
        self.disable_seen = False
        self.block_active = False
        self.drop_request = None
        self.last_fall = None
        self.unknown = []

        # port monitors, each with tx_edge(cycle, ready, beat) and rx_beat(cycle, beat)
        self.monitors = []

        self.rx_beats = 0
        self.tx_beats = 0
        self.tx_ready_cycles = 0
        self.tx_idle_ready = 0
        self.retrains = 0
        self.retrain_requests = []
        self.link_events = []
        self.releases = []             # first cycle out of reset, for each reset
        self.cover = collections.Counter({name: 0 for name in COVER_POINTS})

        self.idle_inputs()

    # -------------------------------------------------------------------------
    # Pins
    # -------------------------------------------------------------------------

    def idle_inputs(self):
        dut = self.dut
        dut.lphy_rx_valid_i.value = 0
        dut.lphy_rx_data_i.value = 0
        dut.lphy_rx_sop_i.value = 0
        dut.lphy_rx_sop_pos_i.value = 0
        dut.lphy_rx_sop_dllp_i.value = 0
        dut.lphy_rx_eop_i.value = 0
        dut.lphy_rx_eop_pos_i.value = 0
        dut.lphy_rx_eop_err_i.value = 0
        dut.lphy_tx_ready_i.value = 0
        dut.lphy_link_up_i.value = int(self.link_up)
        dut.lphy_recovery_i.value = 0

    def drive_beat(self, beat):
        dut = self.dut
        if beat is None:
            dut.lphy_rx_valid_i.value = 0
            dut.lphy_rx_sop_i.value = 0
            dut.lphy_rx_eop_i.value = 0
            return
        sop, sop_pos, sop_dllp = Beat.slots(beat.sop)
        eop, eop_pos, eop_err = Beat.slots(beat.eop)
        dut.lphy_rx_valid_i.value = 1
        dut.lphy_rx_data_i.value = beat.data_int()
        dut.lphy_rx_sop_i.value = sop
        dut.lphy_rx_sop_pos_i.value = sop_pos
        dut.lphy_rx_sop_dllp_i.value = sop_dllp
        dut.lphy_rx_eop_i.value = eop
        dut.lphy_rx_eop_pos_i.value = eop_pos
        dut.lphy_rx_eop_err_i.value = eop_err

    # -------------------------------------------------------------------------
    # LinkUp control for tests
    # -------------------------------------------------------------------------

    def start_link(self, delay=None):
        """Bring LinkUp high after a delay (cycles)."""
        self.up_at = self.cycle + (delay if delay is not None else self.rng.randint(*self.up_delay))

    def set_link_now(self, up):
        self._set_link(bool(up))

    def drop_link(self, cycles):
        """LinkUp low at the next step, for at least the given number of cycles."""
        self.drop_request = cycles

    def retrain(self, cycles=None):
        if cycles is None:
            cycles = self.rng.randint(*self.recovery_cycles)
        self.recovery = max(self.recovery, cycles)
        self.retrains += 1
        self.partner.retrained(self.cycle)

    def _set_link(self, up):
        if up == self.link_up:
            return
        self.link_up = up
        self.link_events.append((self.cycle, up))
        if not up:
            self.last_fall = self.cycle
            self._cover_link_down()
        self.packer.clear()
        self.unpacker.clear()
        self.recovery = 0
        self.partner.link_changed(up, self.cycle)

    def _cover_link_down(self):
        dl_up = read_data(self.dut.dl_up_o)
        contain = read_data(self.dut.contain_o)
        if contain:
            self.cover["link_down_block_containment"] += 1
        elif dl_up:
            self.cover["link_down_block_dl_active"] += 1
        else:
            self.cover["link_down_block_inactive"] += 1
        if self.packer.busy():
            self.cover["link_down_mid_rx_packet"] += 1
        if self.unpacker.cur is not None:
            self.cover["link_down_mid_tx_packet"] += 1

    def _cover_beat(self, side, starts, ends, open_packet):
        if starts == SLOTS:
            self.cover[f"{side}_beat_four_starts"] += 1
        if ends == SLOTS:
            self.cover[f"{side}_beat_four_ends"] += 1
        if open_packet:
            self.cover[f"{side}_packet_crosses_beat"] += 1

    # -------------------------------------------------------------------------
    # One clock
    # -------------------------------------------------------------------------

    def step(self, cycle, in_reset=False):
        """Called once per cycle right after the rising edge."""
        dut = self.dut
        self.cycle = cycle
        faults = None if in_reset else self.unknown
        where = f"cycle {cycle}"

        # transmit beat taken at this edge
        taken = None
        if self.ready and read_control(dut.lphy_tx_valid_o, faults, where):
            self.tx_beats += 1
            if self.link_up:
                sop = read_control(dut.lphy_tx_sop_o, faults, where)
                eop = read_control(dut.lphy_tx_eop_o, faults, where)
                taken = (read_data(dut.lphy_tx_data_o),
                         sop,
                         read_control(dut.lphy_tx_sop_pos_o, faults, where),
                         read_control(dut.lphy_tx_sop_dllp_o, faults, where),
                         eop,
                         read_control(dut.lphy_tx_eop_pos_o, faults, where))
                packets = self.unpacker.unpack(cycle, *taken)
                self._cover_beat("tx", bin(sop).count("1"), bin(eop).count("1"),
                                 self.unpacker.cur is not None)
                for packet in packets:
                    self.partner.receive(packet, cycle)
        elif self.ready:
            self.tx_idle_ready += 1
        if self.ready:
            self.tx_ready_cycles += 1
        for monitor in self.monitors:
            monitor.tx_edge(cycle, self.ready, taken)

        # reset release
        active = not in_reset and bool(read_data(dut.rst_ni))
        if active and not self.block_active:
            self.releases.append(cycle)
        self.block_active = active

        # link disable and retrain requests
        # The link outputs are taken only while the block is out of reset,
        # because they hold random values until the reset takes effect. Over a
        # reset the level of link-disable taken last holds.
        disable = self.disable_seen
        retrain = 0
        if active:
            disable = bool(read_control(dut.lphy_link_disable_o, faults, where))
            retrain = read_control(dut.lphy_retrain_o, faults, where)
        if retrain:
            self.retrain_requests.append(cycle)
            if self.link_up:
                self.cover["retrain_request"] += 1
                self.retrain()
        if disable and not self.disable_seen:
            self.cover["link_disable"] += 1
            self.link_events.append((cycle, "disable"))
            if self.link_up and self.down_at is None:
                self.down_at = cycle + self.rng.randint(*self.down_delay)
        if not disable and self.disable_seen:
            self.link_events.append((cycle, "release"))
            if not self.link_up and self.up_at is None:
                self.start_link()
        self.disable_seen = disable

        # LinkUp
        if self.drop_request is not None:
            self.forced_down = max(self.forced_down, self.drop_request)
            self.up_at = None
            self.down_at = None
            self._set_link(False)
            self.start_link(self.drop_request)
            self.drop_request = None
        if self.forced_down:
            self.forced_down -= 1
        if self.link_up and self.down_at is not None and cycle >= self.down_at:
            self.down_at = None
            self._set_link(False)
        if (not self.link_up and self.up_at is not None and cycle >= self.up_at
                and not disable and not self.forced_down and not self.hold_down):
            self.up_at = None
            self._set_link(True)

        self.partner.tick(cycle)

        # receive beat for the next edge
        beat = None
        if self.recovery:
            self.recovery -= 1
        elif self.link_up:
            self.credit = min(self.credit + self.rx_rate, 1.0)
            if self.credit >= 1.0:
                beat = self.packer.next_beat(self.partner.pull_tx)
                if beat is not None:
                    self.credit -= 1.0
                    self.rx_beats += 1
                    self._cover_beat("rx", len(beat.sop), len(beat.eop), self.packer.busy())
        self.drive_beat(beat)

        # the block samples this beat at the next edge
        if beat is not None:
            for monitor in self.monitors:
                monitor.rx_beat(cycle + 1, beat)

        # transmit ready for the next edge
        self.ready = int(not self.recovery and self.rng.random() < self.tx_rate)
        dut.lphy_tx_ready_i.value = self.ready
        dut.lphy_link_up_i.value = int(self.link_up)
        dut.lphy_recovery_i.value = int(self.recovery > 0)
