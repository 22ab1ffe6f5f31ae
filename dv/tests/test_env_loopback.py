# =============================================================================
# test_env_loopback.py : link partner and LPHY model back to back
# =============================================================================

import os
import random
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "env"))
sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from frp_env.lphy import BeatPacker, BeatUnpacker, LINK_RATE  # noqa: E402
from frp_env.partner import DL_ACTIVE, LinkPartner, TINY_CREDITS  # noqa: E402
from frp_model import Config, linkdown  # noqa: E402
from frp_model import tlp as tlpmod  # noqa: E402


# =============================================================================
# Harness
# =============================================================================

class Loopback:
    """Two partners joined by packers and unpackers at the link rate."""

    def __init__(self, seed, **kwargs):
        self.sides = [LinkPartner(seed=seed, name="a", check_block_init=False, **kwargs),
                      LinkPartner(seed=seed + 1, name="b", check_block_init=False, **kwargs)]
        self.packers = [BeatPacker(), BeatPacker()]
        self.unpackers = [BeatUnpacker(), BeatUnpacker()]
        self.credit = [0.0, 0.0]
        self.received = [[], []]
        self.cycle = 0
        for index, side in enumerate(self.sides):
            side.on_tlp = lambda tlp, seq, i=index: self.received[i].append(tlp)

    def link(self, up):
        for side in self.sides:
            side.link_changed(up, self.cycle)
        for item in self.packers + self.unpackers:
            item.clear()

    def run(self, cycles):
        for _ in range(cycles):
            self.cycle += 1
            for index in (0, 1):
                self.sides[index].tick(self.cycle)
            for index in (0, 1):
                self.credit[index] = min(self.credit[index] + LINK_RATE, 1.0)
                if self.credit[index] < 1.0:
                    continue
                beat = self.packers[index].next_beat(self.sides[index].pull_tx)
                if beat is None:
                    continue
                self.credit[index] -= 1.0
                sop, sop_pos, sop_dllp = beat.slots(beat.sop)
                eop, eop_pos, _ = beat.slots(beat.eop)
                packets = self.unpackers[1 - index].unpack(
                    self.cycle, beat.data_int(), sop, sop_pos, sop_dllp, eop, eop_pos)
                for packet in packets:
                    self.sides[1 - index].receive(packet, self.cycle)

    def run_until_idle(self, limit):
        for _ in range(limit // 100):
            self.run(100)
            if all(side.idle() for side in self.sides):
                return True
        return False


def payload(index, size):
    return bytes((index * 7 + k) & 0xFF for k in range(size))


def mem_write(address, data):
    dws = len(data) // 4
    header = bytes([0x40, 0x00, (dws >> 8) & 0x3, dws & 0xFF, 0x00, 0x00, 0x00, 0xFF])
    return header + address.to_bytes(4, "big") + data


# =============================================================================
# Tests
# =============================================================================

def test_loopback_bringup():
    loop = Loopback(seed=11)
    loop.link(True)
    loop.run(2000)
    assert [side.state for side in loop.sides] == [DL_ACTIVE, DL_ACTIVE]
    assert all(not side.violations for side in loop.sides)


@pytest.mark.parametrize("errors", [False, True])
def test_loopback_exactly_once(errors):
    loop = Loopback(seed=21 if errors else 31)
    if errors:
        for side in loop.sides:
            side.tlp_error_rate = 0.05
            side.dllp_error_rate = 0.05
            side.dllp_drop_rate = 0.02
            side.dllp_repeat_rate = 0.02
            side.rx_tlp_error_rate = 0.02
    loop.link(True)
    loop.run(1000)
    sent = [[], []]
    for n in range(5000):
        side = n % 2
        tlp = mem_write(0x1000 + 64 * n, payload(n, 64))
        sent[side].append(tlp)
        loop.sides[side].send_tlp(tlp)
    assert loop.run_until_idle(400000)
    for index in (0, 1):
        assert loop.received[1 - index] == sent[index]
        # corruption by the far side's transmitter looks like a fault of that side here
        unexpected = [v for v in loop.sides[index].violations
                      if not errors or "bad LCRC" not in v and "bad CRC" not in v]
        assert not unexpected, unexpected[:5]
    if errors:
        assert loop.sides[0].stats["replays_nak"] > 0
        assert loop.sides[1].stats["rx_tlp_bad"] > 0 and loop.sides[0].stats["rx_nak"] > 0


def test_loopback_sequence_wrap_and_tiny_credits():
    loop = Loopback(seed=41, credits=TINY_CREDITS)
    loop.link(True)
    loop.run(1000)
    sent = []
    for n in range(4500):
        tlp = mem_write(0x2000 + 4 * n, payload(n, 4))
        sent.append(tlp)
        loop.sides[0].send_tlp(tlp)
    assert loop.run_until_idle(600000)
    assert loop.received[1] == sent
    assert loop.sides[0].next_transmit_seq == 4500 % 4096


def test_loopback_nak_storm_and_nullified():
    loop = Loopback(seed=51)
    loop.link(True)
    loop.run(1000)
    sent = []
    for n in range(300):
        tlp = mem_write(0x3000 + 16 * n, payload(n, 16))
        sent.append(tlp)
        loop.sides[0].send_tlp(tlp)
    loop.sides[0].nullify_count = 5
    loop.run(50)
    loop.sides[1].nak_storm(20)
    assert loop.run_until_idle(200000)
    assert loop.received[1] == sent
    assert loop.sides[1].stats["rx_nullified"] == 5
    assert loop.sides[0].stats["rx_nak"] >= 20
    assert not loop.sides[0].violations and not loop.sides[1].violations


def test_loopback_detects_faults():
    """The partner must flag a credit overrun and an Ack for an unsent TLP."""
    loop = Loopback(seed=61, credits=TINY_CREDITS)
    loop.link(True)
    loop.run(1000)
    side_a, side_b = loop.sides
    side_a.tx_limit[0] = [None, None]
    for n in range(10):
        side_a.send_tlp(mem_write(0x4000 + 16 * n, payload(n, 16)))
    loop.run(200)
    assert any("exceeded P header credits" in v for v in side_b.violations)
    from cocotbext.pcie.core.dllp import Dllp
    side_b.send_raw_dllp(Dllp.create_ack((side_a.next_transmit_seq + 5) % 4096))
    loop.run(50)
    assert any("names an unsent TLP" in v for v in side_a.violations)


# =============================================================================
# Link-down rule
# =============================================================================

class FakeLink:
    def __init__(self):
        self.period = 1
        self.link_up = True


def test_loopback_link_down_periods():
    loop = Loopback(seed=41)
    for side in loop.sides:
        side.flush_on_link_down = True
    sent = []
    received = []
    for period in range(6):
        loop.link(True)
        loop.run(600)
        batch = [mem_write(0x2000 + 64 * n, payload(1000 * period + n, 64)) for n in range(300)]
        sent.append(batch)
        for tlp in batch:
            loop.sides[0].send_tlp(tlp)
        start = len(loop.received[1])
        loop.run(200 + 150 * period)
        received.append(loop.received[1][start:])
        loop.link(False)
        loop.run(20)
        assert not loop.sides[0].tl_queue and not loop.sides[0].replay
    for batch, got in zip(sent, received):
        assert got == batch[:len(got)]
    assert any(len(got) < len(batch) for batch, got in zip(sent, received))


def test_linkdown_rules_detect_faults():

    def pairs(raw):
        return tlpmod.enabled_bytes(tlpmod.decode(raw))

    first, second, third = (mem_write(0x1000 * (n + 1) + 0xF80, payload(n, 256)) for n in range(3))

    # a prefix per closed period passes, a repeat in a later period fails
    link = FakeLink()
    inbound = linkdown.InboundPeriods(Config(), link)
    inbound.link_delivered(first)
    inbound.link_delivered(second)
    inbound.axi_written(pairs(first))
    link.link_up = False
    link.period, link.link_up = 2, True
    inbound.link_delivered(third)
    inbound.axi_written(pairs(third))
    inbound.finish()
    assert not inbound.errors and inbound.lost_tlps == 1
    inbound.axi_written(pairs(third))
    assert inbound.errors

    # a reorder inside an open period fails
    link = FakeLink()
    inbound = linkdown.InboundPeriods(Config(), link)
    inbound.link_delivered(first)
    inbound.link_delivered(second)
    inbound.axi_written(pairs(second))
    assert inbound.errors

    # a burst cut short fails when its period ends
    link = FakeLink()
    inbound = linkdown.InboundPeriods(Config(), link)
    inbound.link_delivered(first)
    inbound.axi_written(pairs(first)[:64])
    link.link_up = False
    inbound.finish()
    assert inbound.errors

    # the outbound rules per write, and per AXI burst as the AXI slave reports them
    for by_burst in (False, True):

        # an outbound write answered OKAY must arrive whole in an open period
        link = FakeLink()
        outbound = linkdown.OutboundPeriods(Config(), link)
        if by_burst:
            outbound.follow_bursts()
        index = outbound.write_issued(0x8000_0000, payload(5, 300))
        if by_burst:
            outbound.burst_response(outbound.burst_started(0x8000_0000, 3, 128), 0)
        outbound.response(index, 0)
        outbound.tlp_received(mem_write(0x8000_0000, payload(5, 300)[:100]))
        outbound.finish()
        assert outbound.errors, by_burst

        # a write's TLP after its period ended fails
        link = FakeLink()
        outbound = linkdown.OutboundPeriods(Config(), link)
        if by_burst:
            outbound.follow_bursts()
        outbound.write_issued(0x8000_0000, payload(6, 64))
        if by_burst:
            outbound.burst_started(0x8000_0000, 1, 128)
        link.period = 2
        outbound.tlp_received(mem_write(0x8000_0000, payload(6, 64)))
        assert outbound.errors, by_burst

    # writes queued before their AWs take their bursts in issue order
    link = FakeLink()
    outbound = linkdown.OutboundPeriods(Config(), link)
    outbound.follow_bursts()
    queued = [(0x8000_0000 + 0x200 * n, payload(7 + n, 256)) for n in range(3)]
    indices = [outbound.write_issued(address, data) for address, data in queued]
    for index, (address, data) in zip(indices, queued):
        outbound.burst_response(outbound.burst_started(address, 2, 128), 0)
        outbound.tlp_received(mem_write(address, data))
        outbound.response(index, 0)
    outbound.finish()
    assert not outbound.errors and outbound.checks == 3, outbound.errors
    outbound = linkdown.OutboundPeriods(Config(), link)
    outbound.follow_bursts()
    for address, data in queued:
        outbound.write_issued(address, data)
    outbound.burst_started(queued[1][0], 2, 128)
    assert outbound.errors and "next byte of the write" in outbound.errors[0]


# =============================================================================
# VC1
# =============================================================================

VC1_TCS = 0xF0
VC0_TCS = 0x0F


def tc_write(address, data, tc):
    raw = bytearray(mem_write(address, data))
    raw[1] = tc << 4
    return bytes(raw)


def enable_both(loop, at=(None, None)):
    for side, cycle in zip(loop.sides, at):
        side.set_vc_map(vc0=VC0_TCS, vc1=VC1_TCS)
        side.enable_vc1(at=cycle)


def by_vc(tlps):
    split = {0: [], 1: []}
    for tlp in tlps:
        split[1 if VC1_TCS >> (tlp[1] >> 4 & 7) & 1 else 0].append(tlp)
    return split


def send_mixed(loop, count, sizes=(16, 64, 256)):
    sent = [[], []]
    for n in range(count):
        side = n % 2
        tc = (n // 2) % 8
        tlp = tc_write(0x10000 + 256 * n, payload(n, sizes[n % len(sizes)]), tc)
        sent[side].append(tlp)
        loop.sides[side].send_tlp(tlp)
    return sent


def check_delivered(loop, sent):
    for index in (0, 1):
        got = by_vc(loop.received[1 - index])
        want = by_vc(sent[index])
        assert got == want, (f"side {index}: VC0 {len(got[0])} of {len(want[0])}, "
                             f"VC1 {len(got[1])} of {len(want[1])}")


def test_loopback_vc1_negotiates_and_carries_both_vcs():
    loop = Loopback(seed=71)
    enable_both(loop)
    loop.link(True)
    loop.run(3000)
    assert all(side.vc1_ready() for side in loop.sides)
    sent = send_mixed(loop, 2000)
    assert loop.run_until_idle(400000)
    check_delivered(loop, sent)
    for side in loop.sides:
        assert not side.violations, side.violations[:5]
        assert side.stats["tx_vc1_tlp"] == 500 and side.stats["rx_vc1_tlp"] == 500


def test_loopback_vc1_lost_and_repeated_initfc():
    loop = Loopback(seed=81)
    enable_both(loop)
    for side in loop.sides:
        side.inject_fc_faults(vc=1, kinds=("InitFC1", "InitFC2"), drop=4, corrupt=3, repeat=3)
        side.dllp_drop_rate = 0.05
        side.dllp_repeat_rate = 0.05
    loop.link(True)
    loop.run(8000)
    assert all(side.vc1_ready() for side in loop.sides)
    for side in loop.sides:
        assert side.stats["vc1_fc_drop"] == 4 and side.stats["vc1_fc_corrupt"] == 3
        assert side.stats["vc1_fc_repeat"] == 3
    sent = send_mixed(loop, 600)
    assert loop.run_until_idle(400000)
    check_delivered(loop, sent)
    for side in loop.sides:
        unexpected = [v for v in side.violations if "bad CRC" not in v]
        assert not unexpected, unexpected[:5]


def test_loopback_vc1_enabled_late_or_never():
    loop = Loopback(seed=91)
    enable_both(loop, at=(None, 6000))
    loop.link(True)
    loop.run(5000)
    side_a, side_b = loop.sides
    assert side_a.state == side_b.state == DL_ACTIVE
    assert side_a.vc1.state == "VC1 FC_INIT1" and not side_b.vc1.enabled
    assert side_b.stats["vc1_fc_discarded"] > 0

    # VC0 runs while VC1 waits
    for n in range(50):
        side_a.send_tlp(tc_write(0x1000 + 64 * n, payload(n, 64), n % 4))
    loop.run(3000)
    assert len(loop.received[1]) == 50
    loop.run(3000)
    assert side_a.vc1_ready() and side_b.vc1_ready()
    assert not side_a.violations and not side_b.violations


def test_loopback_vc1_renegotiates_after_link_loss():
    loop = Loopback(seed=101)
    for side in loop.sides:
        side.flush_on_link_down = True
    enable_both(loop)
    for period in range(4):
        loop.link(True)
        loop.run(3000)
        assert all(side.vc1_ready() for side in loop.sides), period
        sent = send_mixed(loop, 200)
        assert loop.run_until_idle(200000)
        check_delivered(loop, sent)
        loop.received = [[], []]
        loop.link(False)
        loop.run(50)
        assert all(side.vc1.state == "VC1 off" for side in loop.sides)
    assert all(side.cover["vc1_negotiated"] == 4 for side in loop.sides)
    assert all(not side.violations for side in loop.sides)


def test_loopback_vc1_random_enables_and_loss():
    """Both sides, enables at any time, lossy DLLPs and LinkUp loss.

    No VC1 TLP may leave without the other side's VC1 credits, which the
    receiving partner reports, and once both sides have enabled VC1 in a
    link-up period both reach the negotiated state.
    """
    for seed in range(8):
        loop = Loopback(seed=200 + seed)
        rng = random.Random(seed)
        for side in loop.sides:
            side.set_vc_map(vc0=VC0_TCS, vc1=VC1_TCS)
            side.dllp_drop_rate = rng.choice((0.0, 0.02, 0.1))
            side.dllp_error_rate = rng.choice((0.0, 0.02))
            side.dllp_repeat_rate = rng.choice((0.0, 0.05))
            side.vc1_send_in_init2 = rng.random() < 0.5
        for period in range(3):
            loop.link(True)
            for side in loop.sides:
                if not side.vc1.enabled:
                    side.enable_vc1(at=loop.cycle + rng.randrange(0, 4000))
            # VC1 TCs only where both sides have VC1 in use
            for n in range(300):
                both = all(side.vc1_ready() for side in loop.sides)
                tc = rng.randrange(8) if both else rng.randrange(4)
                loop.sides[n % 2].send_tlp(tc_write(0x4000 + 64 * n, payload(n, 64), tc))
                loop.run(rng.randrange(0, 20))
            loop.run(rng.randrange(1000, 6000))
            if period < 2 and rng.random() < 0.7:
                loop.link(False)
                loop.run(30)
        loop.run(20000)
        assert all(side.vc1_ready() for side in loop.sides), [side.vc1.state for side in loop.sides]
        sent = send_mixed(loop, 400)
        loop.received = [[], []]
        assert loop.run_until_idle(400000)
        check_delivered(loop, sent)
        for side in loop.sides:
            unexpected = [v for v in side.violations if "bad CRC" not in v]
            assert not unexpected, (seed, unexpected[:5])


def test_loopback_vc1_weights():
    loop = Loopback(seed=111, credits={0: (127, 2047), 1: (32, 32), 2: (0, 0)},
                    vc1_credits={0: (127, 2047), 1: (32, 32), 2: (0, 0)})
    enable_both(loop)
    loop.link(True)
    loop.run(3000)
    side_a = loop.sides[0]
    side_a.set_vc_weights(3, 1)
    for n in range(800):
        side_a.send_tlp(tc_write(0x1000 + 64 * n, payload(n, 64), 1))
        side_a.send_tlp(tc_write(0x9000 + 64 * n, payload(n, 64), 5))
    loop.run(4000)
    first = by_vc(loop.received[1][:400])
    share = len(first[0]) / 400
    assert abs(share - 0.75) < 0.05, share
    assert loop.run_until_idle(400000)
    assert not any(side.violations for side in loop.sides)


def test_loopback_vc1_isolated_from_withheld_vc0_credits():
    loop = Loopback(seed=121)
    enable_both(loop)
    loop.link(True)
    loop.run(3000)
    side_a, side_b = loop.sides
    side_b.hold_credits(0)
    for n in range(300):
        side_a.send_tlp(tc_write(0x1000 + 64 * n, payload(n, 64), 0))
        side_a.send_tlp(tc_write(0x9000 + 64 * n, payload(n, 64), 6))
    loop.run(20000)
    got = by_vc(loop.received[1])
    assert len(got[1]) == 300 and len(got[0]) < 300
    side_b.hold_credits(0, False)
    assert loop.run_until_idle(400000)
    assert len(by_vc(loop.received[1])[0]) == 300
    assert not side_a.violations and not side_b.violations


def test_loopback_vc1_detects_faults():
    """The partner flags VC1 TLPs without its VC1 InitFC1 or beyond its VC1 credits,
    TLPs on a TC it has not mapped, and flow control DLLPs of VC 2 to 7."""
    tiny = {0: (1, 8), 1: (1, 1), 2: (0, 0)}
    loop = Loopback(seed=131, vc1_credits=tiny)
    enable_both(loop)
    loop.link(True)
    loop.run(3000)
    side_a, side_b = loop.sides
    assert side_a.vc1_ready() and side_b.vc1_ready()

    # beyond the VC1 credits
    side_a.vc1.tx_limit = {t: [None, None] for t in range(3)}
    for n in range(10):
        side_a.send_tlp(tc_write(0x4000 + 16 * n, payload(n, 16), 5))
    loop.run(300)
    assert any("exceeded VC1 P header credits" in v for v in side_b.violations)

    # VC 2 to 7 flow control
    side_a.send_fc_dllp("UpdateFC", 0, 3, 1, 8)
    loop.run(50)
    assert any("UpdateFC for VC3" in v for v in side_b.violations)

    # VC1 TLP before the partner's VC1 InitFC1, and on a TC the partner has not mapped
    loop = Loopback(seed=141)
    side_a, side_b = loop.sides
    side_a.set_vc_map(vc0=VC0_TCS, vc1=VC1_TCS)
    side_a.enable_vc1()
    loop.link(True)
    loop.run(2000)
    side_a.vc1.state = "VC1 active"
    side_a.vc1.tx_limit = {t: [None, None] for t in range(3)}
    side_b.set_vc_map(vc0=0x0F, vc1=VC1_TCS)
    side_b.vc_map.vc1_en = True
    side_a.send_tlp(tc_write(0x5000, payload(1, 16), 7))
    loop.run(300)
    assert any("before the partner sent its VC1 InitFC1" in v for v in side_b.violations)
    side_b.vc_map.vc1_en = False
    side_a.send_tlp(tc_write(0x5100, payload(2, 16), 6))
    loop.run(300)
    assert any("TC6, unmapped at the partner" in v for v in side_b.violations)


def test_loopback_vc1_credits_held_and_ignored():
    tiny = {0: (2, 16), 1: (1, 1), 2: (0, 0)}
    loop = Loopback(seed=151, vc1_credits=tiny)
    enable_both(loop)
    loop.link(True)
    loop.run(3000)
    side_a, side_b = loop.sides
    side_b.hold_vc1_credits = True
    for n in range(20):
        side_a.send_tlp(tc_write(0x1000 + 64 * n, payload(n, 64), 4))
        side_a.send_tlp(tc_write(0x9000 + 64 * n, payload(n, 64), 1))
    loop.run(5000)
    got = by_vc(loop.received[1])
    assert len(got[0]) == 20 and len(got[1]) == 2
    side_b.hold_vc1_credits = False
    assert loop.run_until_idle(100000)
    assert len(by_vc(loop.received[1])[1]) == 20 and not side_b.violations

    # a partner that ignores the block's VC1 credits overruns them
    side_a.ignore_vc1_credits = True
    side_b.hold_vc1_credits = True
    for n in range(6):
        side_a.send_tlp(tc_write(0x2000 + 64 * n, payload(n, 64), 4))
    loop.run(2000)
    assert any("exceeded VC1 P header credits" in v for v in side_b.violations)


def test_vc_port_monitor_finds_tc_and_kind():
    """The per-VC latency monitor sees each TLP's TC at both ports, across beats."""
    from frp_env import crc
    from frp_env.dl_ports import VcPortMonitor, header_kind, header_tc
    from frp_env.lphy import DLLP, TLP, Packet
    from cocotbext.pcie.core.dllp import Dllp

    packets = []
    for n in range(40):
        # a first frame of 31 DWs puts the next start in the last DW of the beat
        size = 104 if n == 0 else (16, 64, 256, 4)[n % 4]
        packets.append(Packet(TLP, crc.frame_tlp(n, tc_write(0x1000 * n, payload(n, size), n % 8))))
        if n % 3 == 1:
            packets.append(Packet(DLLP, crc.frame_dllp(Dllp.create_ack(n).pack())))
    queue = list(packets)
    packer = BeatPacker()
    monitor = VcPortMonitor()
    edge = 0
    while queue or packer.busy():
        beat = packer.next_beat(lambda: queue.pop(0) if queue else None)
        edge += 1
        if beat is None:
            continue
        monitor.rx_beat(edge, beat)
        sop, sop_pos, sop_dllp = beat.slots(beat.sop)
        eop, eop_pos, _ = beat.slots(beat.eop)
        monitor.tx_edge(edge, 1, (beat.data_int(), sop, sop_pos, sop_dllp, eop, eop_pos))
    assert [header[1] >> 4 & 7 for _, header in monitor.rx] == [n % 8 for n in range(40)]
    assert [header_tc(dw0) for _, dw0 in monitor.tx] == [n % 8 for n in range(40)]
    assert all(header_kind(dw0) == (0b010, 0) for _, dw0 in monitor.tx)
    assert all(start <= end for (start, _), (end, _) in zip(monitor.tx, monitor.rx))
    assert monitor.tx[1][0] == 1 and monitor.rx[1][0] == 2


def test_vc_port_monitor_flow_control_dllps():
    from frp_env import crc
    from frp_env.dl_ports import VcPortMonitor
    from frp_env.lphy import DLLP, Packet
    from frp_env.partner import INIT1_TYPES, UPDATE_TYPES, fc_dllp
    from cocotbext.pcie.core.dllp import Dllp

    frames = [crc.frame_dllp(fc_dllp(INIT1_TYPES, 0, 32, 512, vc=1).pack()),
              crc.frame_dllp(fc_dllp(UPDATE_TYPES, 1, 4, 4, vc=5).pack()),
              crc.frame_dllp(Dllp.create_ack(7).pack())]
    bad = bytearray(crc.frame_dllp(fc_dllp(UPDATE_TYPES, 0, 1, 8, vc=3).pack()))
    bad[4] ^= 1
    queue = [Packet(DLLP, frame) for frame in frames + [bytes(bad)]]
    monitor = VcPortMonitor()
    beat = BeatPacker().next_beat(lambda: queue.pop(0) if queue else None)
    monitor.rx_beat(1, beat)
    assert monitor.rx_fc == [(1, "InitFC1", 1), (1, "UpdateFC", 5)]


# =============================================================================
# Scoreboard per VC
# =============================================================================

class FakeTb:
    def __init__(self, tcmap):
        self.cfg = Config()
        self.cfg.vc_map = tcmap
        self.cfg.partner = {0: (64, 512), 1: (32, 32), 2: (0, 0)}
        self.cfg.partner_vc1 = {0: (64, 512), 1: (32, 32), 2: (0, 0)}
        self.cycle = 0


def test_scoreboard_keeps_one_inbound_order_per_vc():
    from frp_env.tb import Scoreboard
    from frp_model.vc import TcMap
    board = Scoreboard(FakeTb(TcMap(vc0=0x07, vc1=0x70, vc1_en=True)))
    writes = [tlpmod.mem_write(0x1000 * (n + 1), payload(n, 64), tc=(0, 5, 1, 6)[n]) for n in range(4)]
    for raw in writes:
        board.partner_sent(raw)

    # an unmapped TC is Malformed, so its bytes are expected nowhere
    board.partner_sent(tlpmod.mem_write(0x9000, payload(9, 64), tc=7))

    def pairs(raw):
        return tlpmod.enabled_bytes(tlpmod.decode(raw))

    # VC1 passes VC0 on AXI, each VC in its own order, on its own ID with its TC
    board.axi_master_write(pairs(writes[1]), axi_id=1, user=5)
    board.axi_master_write(pairs(writes[0]), axi_id=0, user=0)
    board.axi_master_write(pairs(writes[3]), axi_id=1, user=6)
    board.axi_master_write(pairs(writes[2]), axi_id=0, user=1)
    board.check_inbound_writes()
    assert not board.errors, board.errors

    # a wrong user field, and VC1 bytes on ID 0, both fail
    board = Scoreboard(FakeTb(TcMap(vc0=0x07, vc1=0x70, vc1_en=True)))
    for raw in writes:
        board.partner_sent(raw)
    board.axi_master_write(pairs(writes[0]), axi_id=0, user=2)
    board.axi_master_write(pairs(writes[1]), axi_id=0, user=5)
    assert any("user 2 carries a TLP of TC0" in text for text in board.errors)
    assert any(text.startswith("AXI byte") for text in board.inbound.errors)


def test_scoreboard_checks_outbound_writes_per_tc():
    from frp_env.tb import Scoreboard
    from frp_model.vc import TcMap
    board = Scoreboard(FakeTb(TcMap(vc0=0x03, vc1=0x0C, vc1_en=True)))
    board.axi_slave_write(0x1000, payload(1, 64), tc=0)
    board.axi_slave_write(0x2000, payload(2, 64), tc=3)
    board.axi_slave_write(0x3000, payload(3, 64), tc=1)
    board.partner_received(tlpmod.mem_write(0x2000, payload(2, 64), requester_id=0, tc=3))
    board.partner_received(tlpmod.mem_write(0x1000, payload(1, 64), requester_id=0))
    board.partner_received(tlpmod.mem_write(0x3000, payload(3, 64), requester_id=0, tc=1))
    board.check_outbound_writes()
    assert not board.errors, board.errors

    board = Scoreboard(FakeTb(TcMap(vc0=0x03, vc1=0x0C, vc1_en=True)))
    board.axi_slave_write(0x2000, payload(2, 64), tc=3)
    board.partner_received(tlpmod.mem_write(0x2000, payload(2, 64), requester_id=0, tc=2))
    board.check_outbound_writes()
    assert len(board.errors) == 2 and all("TC" in text for text in board.errors)
