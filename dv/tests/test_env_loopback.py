# =============================================================================
# test_env_loopback.py : link partner and LPHY model back to back
# =============================================================================

import os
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

    # an outbound write answered OKAY must arrive whole in an open period
    link = FakeLink()
    outbound = linkdown.OutboundPeriods(Config(), link)
    index = outbound.write_issued(0x8000_0000, payload(5, 300))
    outbound.response(index, 0)
    outbound.tlp_received(mem_write(0x8000_0000, payload(5, 300)[:100]))
    outbound.finish()
    assert outbound.errors

    # a write's TLP after its period ended fails
    link = FakeLink()
    outbound = linkdown.OutboundPeriods(Config(), link)
    outbound.write_issued(0x8000_0000, payload(6, 64))
    link.period = 2
    outbound.tlp_received(mem_write(0x8000_0000, payload(6, 64)))
    assert outbound.errors
