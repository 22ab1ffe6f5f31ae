# =============================================================================
# test_dl_bringup.py : data link initialization at the top
# =============================================================================

import cocotb
from cocotbext.pcie.core.dllp import Dllp

from frp_env.lphy import DLLP, Packet
from frp_env import crc
from frp_env.partner import (DL_ACTIVE, DL_INIT1, INIT1_TYPES, INIT2_TYPES, UPDATE_TYPES, fc_dllp)
from frp_env.tb import EP_BAR32, FrpTb
from frp_model import link_control
from frp_model import tlp as tlpmod


def dllp_type(packet):
    if packet.kind != DLLP:
        return None
    try:
        return Dllp.unpack(packet.data[:4]).type
    except Exception:
        return None


async def round_trip(tb, address, size=256):
    """One AXI write to the endpoint and a read back, checked against the model."""
    data = bytes((address + k * 13) & 0xFF for k in range(size))
    tb.scoreboard.axi_slave_write(address, data)
    write = await tb.axi.write(address, data)
    assert write.resp == 0, f"write response {write.resp}"
    read = await tb.axi.read(address, size)
    assert read.resp == 0, f"read response {read.resp}"
    expected = bytes(tb.scoreboard.mirror[address + k] for k in range(size))
    assert read.data == expected, "read data differs from what was written"
    assert tb.ep_mem32[address - EP_BAR32:address - EP_BAR32 + size] == expected


async def drop_in_init_and_recover(tb, hold, address):
    """Drop LinkUp while held in FC_INIT, release the hold, then bring up and check."""
    tb.lphy.drop_link(300)
    await tb.cycles(5)
    hold["on"] = False
    await tb.cycles(300)
    assert not tb.dl_up_events, "DL_Up rose during FC_INIT or while LinkUp was low"
    await tb.bring_up(limit=20_000)
    await round_trip(tb, address)
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def bringup_initfc_exchange(dut):
    """InitFC1 and InitFC2 sets both ways, then DL_Up, then traffic."""
    tb = FrpTb(dut, seed=101)
    await tb.reset()
    await tb.cycles(5)
    assert not tb.dl_up, "DL_Up high with LinkUp low"
    tb.lphy.start_link(30)
    up_at = await tb.bring_up()
    linkup = [c for c, e in tb.lphy.link_events if e is True][0]
    tb.log.info("DL_Up rose %d cycles after LinkUp", up_at - linkup)

    stats = tb.partner.stats
    assert stats["rx_initfc1"] >= 3, "the block sent no complete InitFC1 set"
    assert stats["rx_initfc2"] >= 1, "the block sent no InitFC2"
    assert tb.partner.block_fc == {0: (64, 1024), 1: (64, 64), 2: (0, 0)}
    assert tb.dl_up_events[0][0] > tb.partner.fi2_trigger_sent
    assert stats["rx_acknak_not_active"] == 0, "Ack or Nak from the block before DL_Active"

    await round_trip(tb, EP_BAR32 + 0x100)
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def lost_initfc(dut):
    """The first InitFC1 and InitFC2 sets are lost in both directions."""
    tb = FrpTb(dut, seed=102)
    lost = {"tx": 0, "rx": 0}

    def drop_first(packet, partner, side):
        kind = dllp_type(packet)
        if kind in INIT1_TYPES + INIT2_TYPES and lost[side] < 6:
            lost[side] += 1
            return []
        return [packet]

    tb.partner.tx_filter = lambda p, s: drop_first(p, s, "tx")
    tb.partner.rx_filter = lambda p, s: drop_first(p, s, "rx")
    init1_times = []
    original = tb.partner._receive_initfc

    def record(dllp):
        if dllp.type == INIT1_TYPES[0]:
            init1_times.append(tb.cycle)
        original(dllp)
    tb.partner._receive_initfc = record

    await tb.reset()
    up_at = await tb.bring_up(limit=20_000)
    assert lost["tx"] == 6 and lost["rx"] == 6
    assert tb.partner.state == DL_ACTIVE
    if len(init1_times) >= 2:
        spacing = init1_times[1] - init1_times[0]
        tb.log.info("InitFC1 resend spacing %d cycles", spacing)
        assert spacing <= tb.cfg.fc_resend + 64, f"InitFC1 resent after {spacing} cycles"
    tb.log.info("DL_Up at cycle %d", up_at)
    await round_trip(tb, EP_BAR32 + 0x2000)
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def repeated_initfc(dut):
    """Every DLLP the partner sends arrives twice."""
    tb = FrpTb(dut, seed=103)
    tb.partner.tx_filter = lambda p, s: [p, p] if p.kind == DLLP else [p]
    await tb.reset()
    await tb.bring_up()
    await round_trip(tb, EP_BAR32 + 0x3000, 512)
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def partner_ahead_in_fc_init1(dut):
    """InitFC2, UpdateFC and a TLP reach the block while it is in FC_INIT1."""
    tb = FrpTb(dut, seed=104)
    partner = tb.partner
    early_address = 0x0004_0000
    early = tlpmod.mem_write(early_address, bytes([0xA5] * 64))

    original = partner.link_changed

    def on_link(up, cycle):
        original(up, cycle)
        if up:
            # drop the normal InitFC1 set queued at LinkUp and lead with the rest
            # The UpdateFC and TLP go first so that they find the block in
            # FC_INIT1. The InitFC2 set then records the credits.
            partner.initfc_queue.clear()
            partner.send_raw_dllp(fc_dllp(UPDATE_TYPES, 0, 64, 512))
            partner.send_raw(Packet("tlp", crc.frame_tlp(0, early), note="early TLP"))
            for t in range(3):
                hdr, data = partner.credits[t]
                partner.send_raw_dllp(fc_dllp(INIT2_TYPES, t, hdr, data))
            partner.initfc_due = cycle + 400
    partner.link_changed = on_link

    await tb.reset()
    await tb.bring_up(limit=20_000)
    await tb.cycles(500)
    assert tb.ram.read(early_address, 64) != bytes([0xA5] * 64), \
        "a TLP received in FC_INIT1 reached the fabric"

    data = bytes(range(256))
    tb.partner.send_tlp(tlpmod.mem_write(0x0005_0000, data, requester_id=0x0100))
    await tb.wait_for(tb.inbound_done, 5000, "inbound write")
    assert tb.ram.read(0x0005_0000, 256) == data
    await tb.quiesce()
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def linkup_lost_in_fc_init2(dut):
    """LinkUp drops while the block waits in FC_INIT2."""
    tb = FrpTb(dut, seed=105)
    partner = tb.partner
    hold = {"on": True}

    def hold_init2(packet, p):
        if hold["on"] and dllp_type(packet) in INIT2_TYPES + UPDATE_TYPES:
            return []
        return [packet]
    partner.tx_filter = hold_init2

    await tb.reset()
    tb.lphy.start_link(20)
    await tb.wait_for(lambda: partner.stats["rx_initfc2"] >= 3, 10_000, "InitFC2 from the block")
    await tb.cycles(100)
    assert not tb.dl_up, "DL_Up rose without an InitFC2 or UpdateFC from the partner"
    await drop_in_init_and_recover(tb, hold, EP_BAR32 + 0x4000)


@cocotb.test()
async def linkup_lost_in_partner_fc_init1(dut):
    """LinkUp drops while the partner still waits in FC_INIT1 and the block in FC_INIT2."""
    tb = FrpTb(dut, seed=108)
    partner = tb.partner
    hold = {"on": True}
    block_init2 = {"count": 0}

    # The partner hears no DLLP of the block, so it stays in FC_INIT1 and
    # sends only InitFC1, which leaves the block waiting in FC_INIT2.
    def deaf(packet, p):
        if hold["on"] and packet.kind == DLLP:
            if dllp_type(packet) in INIT2_TYPES:
                block_init2["count"] += 1
            return []
        return [packet]
    partner.rx_filter = deaf

    await tb.reset()
    tb.lphy.start_link(20)
    await tb.wait_for(lambda: block_init2["count"] >= 3, 10_000, "InitFC2 from the block")
    await tb.cycles(100)
    assert partner.state == DL_INIT1, f"partner in {partner.state}, expected FC_INIT1"
    assert not tb.dl_up, "DL_Up rose without an InitFC2 or UpdateFC from the partner"
    await drop_in_init_and_recover(tb, hold, EP_BAR32 + 0x5000)


@cocotb.test()
async def initfc2_lost_partner_active(dut):
    """The partner goes DL_Active but the block never hears it: a retrain, then link-disable."""
    tb = FrpTb(dut, seed=106, budget=240_000)
    partner = tb.partner
    starve = {"on": True}
    timeout = tb.cfg.init_timeout

    def lose(packet, p):
        if starve["on"] and dllp_type(packet) in INIT2_TYPES + UPDATE_TYPES:
            return []
        return [packet]
    partner.tx_filter = lose

    await tb.reset()
    tb.lphy.start_link(20)
    await tb.wait_for(lambda: partner.state == DL_ACTIVE, 20_000, "partner DL_Active")
    active_at = tb.cycle
    await tb.wait_for(lambda: any(e == "disable" and c > active_at for c, e in tb.lphy.link_events),
                      2 * timeout + 20_000, "link disable after the second init timeout")
    await tb.cycles(2)
    model = link_control.pin_schedule(timeout, tb.lphy.link_events, tb.dl_up_events, tb.cycle)
    expected = link_control.pin_events(model)
    linkup = [c for c, e in tb.lphy.link_events if e is True][0]
    seen = sorted([(c, link_control.RETRAIN) for c in tb.lphy.retrain_requests]
                  + [(c, link_control.DISABLE) for c, e in tb.lphy.link_events
                     if e == "disable" and c > linkup])
    tb.log.info("retrain and link disable %s cycles after LinkUp (init timeout %d)",
                [c - linkup for c, _ in seen], timeout)
    assert seen == expected, f"retrain and link disable at {seen}, model {expected}"
    falls = [c for c, e in tb.lphy.link_events if e is False]
    assert not falls or falls[0] > seen[-1][0], f"LinkUp fell at cycle {falls[0]}, before the link disable"
    assert partner.state == DL_ACTIVE or not tb.lphy.link_up, "the retrain took the partner out of DL_Active"
    assert not tb.dl_up_events
    starve["on"] = False
    await tb.bring_up(limit=20_000)
    assert active_at < tb.cycle
    await round_trip(tb, EP_BAR32 + 0x5000)
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()
