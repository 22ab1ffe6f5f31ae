# =============================================================================
# test_tl_review2.py : cases of the second review, at the top level
# =============================================================================

import cocotb

from frp_env.partner import FC_CPL, FC_NP, FC_P
from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_env import TlTb, pattern
from test_tl_inbound import ReadCapture
from test_tl_review import answer, fill_ring_behind_b

INTX, PME, CONTAIN, DISABLE = 0, 1, 2, 3


def gate_credits(partner, fc_type):
    """Hold the partner's credit returns of one type while the flag is set."""
    return_credits = partner._return_credits
    state = {"withhold": True}

    def gated():
        if not state["withhold"]:
            return_credits()
            return
        keep = [item for item in partner.credit_returns if item[1] == fc_type]
        partner.credit_returns = type(partner.credit_returns)(
            item for item in partner.credit_returns if item[1] != fc_type)
        return_credits()
        partner.credit_returns.extend(keep)
    partner._return_credits = gated
    return state


@cocotb.test()
async def write_read_pme_order(dut):
    """Write W1 with a slow B, a read of the same address, then PM_PME."""
    tb = TlTb(dut, seed=901, budget=100_000)
    await tb.reset()
    await tb.bring_up()
    capture = ReadCapture(tb)
    tb.hold_b(True)
    data = pattern(5, 256)
    tb.partner.send_tlp(tlpmod.mem_write(0x7_0000, data))
    tag = capture.send(0x7_0000, 256)
    tb.partner.send_tlp(tl.message(tl.MSG_PM_PME, tl.MSG_ROUTE_RC))
    await tb.wait_for(lambda: tb.m_aw, 5000, "W1 on AXI")
    await tb.cycles(600)
    assert not tb.m_ar, "the read's AR was issued before W1's B"
    assert tb.level(PME) == 0, "PM_PME took effect before W1's B"
    tb.hold_b(False)
    await tb.wait_for(lambda: capture.done(tag), 5000, "the read's completion")
    assert tb.m_ar[0][0] > tb.m_b[0], "the read's AR was not after W1's B"
    capture.check(tag)
    got = b"".join(tlpmod.decode(raw).data for raw in capture.by_tag[tag])
    assert got == data, "the read returned data from before W1"
    await tb.wait_for(lambda: tb.level(PME) == 1, 1000, "pme_o")
    await tb.quiesce()
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def stray_completion_full_ring(dut):
    """A stale completion while 256 reads of 128 bytes fill the ring behind a held B."""
    tb = TlTb(dut, seed=902, budget=200_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(35)
    held, tasks = await fill_ring_behind_b(tb, 0x7_1000, 9)
    first = held[0][1]
    stale_tag = (((first.tag >> 8) % 3 + 1) << 8) | (first.tag & 0xFF)
    tb.partner.send_tlp(tl.completion(0x0100, tlpmod.CPL_SC, 128, tb.cfg.root_id, stale_tag,
                                      first.address & 0x7F, pattern(3, 128)))
    for _, head in held:
        answer(tb, head, chunk=128)
    await tb.cycles(2000)
    tb.hold_b(False)
    for address, task in tasks:
        result = await task
        assert result.resp == tl.AXI_OKAY, f"read {address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, 128), f"read {address:#x}: data differs"
    counts = await tb.error_counts()
    assert counts[tl.ERR_UNEXP_CPL] >= 1, "the stray completion was not reported"
    assert not tb.level(CONTAIN) and tb.dl_up, "the stray completion started containment"
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def link_disable_slow_link_down(dut):
    """Containment with nothing outstanding and an LPHY that drops LinkUp after 200+ cycles."""
    tb = TlTb(dut, seed=903, budget=200_000)
    tb.lphy.down_delay = (250, 320)
    await tb.reset()
    await tb.bring_up()
    await tb.set_ctrl(fatal_msg_contain=True)
    await tb.quiesce()
    tb.partner.send_tlp(tl.message(tl.MSG_ERR_FATAL, tl.MSG_ROUTE_RC))
    await tb.wait_for(lambda: tb.level(DISABLE) == 1, 5000, "link disable")
    raised = [c for c, levels in tb.levels if levels[DISABLE]][-1]
    await tb.wait_for(lambda: not tb.lphy.link_up, 1000, "LinkUp low")
    fell = tb.lphy.last_fall
    assert fell - raised >= 200, f"LinkUp fell {fell - raised} cycles after link disable"
    for cycle, levels in tb.levels:
        if raised <= cycle <= fell + 1:
            assert levels[DISABLE] == 1, f"link disable fell at cycle {cycle} with LinkUp still high"
            assert levels[CONTAIN] == 1, f"containment ended at cycle {cycle} with LinkUp still high"
    assert not any(c > raised and up for c, up in tb.dl_up_events), "DL_Up rose during containment"
    await tb.bring_up(limit=60_000)
    result = await tb.axi.read(EP_BAR32, 64)
    assert result.resp == tl.AXI_OKAY, "no traffic after the restart"
    tb.scoreboard.checks += 1
    tb.final_check()


@cocotb.test()
async def long_retrain(dut):
    """Recovery held for many replay timeouts with TLPs unacknowledged."""
    tb = TlTb(dut, seed=904, budget=200_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    partner.ack_extra_delay = 20_000
    for n in range(16):
        address = EP_BAR32 + 0x100 * n
        data = pattern(n, 256)
        tb.scoreboard.axi_slave_write(address, data)
        assert (await tb.axi.write(address, data)).resp == tl.AXI_OKAY
    await tb.wait_for(lambda: partner.stats["rx_tlp_accepted"] >= 16, 5000, "writes at the partner")
    before = await tb.read_reg(tl.REG_ERR_COUNT + 4 * tl.ERR_REPLAY_TO)
    pulses = len(tb.retrain_pulses)
    tb.lphy.retrain(12 * tb.cfg.replay_timeout)
    await tb.cycles(2)
    await tb.wait_for(lambda: not tb.lphy.recovery, 20_000, "the end of recovery")
    after = await tb.read_reg(tl.REG_ERR_COUNT + 4 * tl.ERR_REPLAY_TO)
    assert len(tb.retrain_pulses) == pulses, "retrain requested while recovery was high"
    assert after == before, f"{after - before} replay timeouts counted while recovery was high"
    partner.ack_extra_delay = 0
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def ido_completion_order(dut):
    """A completion with IDO set does not pass an older posted write from the root."""
    tb = TlTb(dut, seed=905, budget=100_000,
              credits={FC_P: (1, 32), FC_NP: (8, 8), FC_CPL: (0, 0)})
    await tb.reset()
    await tb.bring_up()
    tb.ram.write(0x7_2000, pattern(13, 256))
    state = gate_credits(tb.partner, FC_P)
    for n in range(6):
        address = EP_BAR32 + 0x40 * n
        data = pattern(n + 40, 64)
        tb.scoreboard.axi_slave_write(address, data)
        assert (await tb.axi.write(address, data)).resp == tl.AXI_OKAY
    capture = ReadCapture(tb)
    tag = capture.send(0x7_2000, 256, attr=tl.ATTR_IDO)
    await tb.cycles(2000)
    early = [n for n, (_, raw) in enumerate(tb.partner_log) if tlpmod.decode(raw).is_cpl]
    state["withhold"] = False
    await tb.wait_for(lambda: capture.done(tag), 5000, "the IDO completion")
    capture.check(tag)
    order = [tlpmod.decode(raw) for _, raw in tb.partner_log]
    first_cpl = next(n for n, head in enumerate(order) if head.is_cpl)
    writes_before = sum(1 for head in order[:first_cpl] if head.is_mem and head.has_data)
    assert not early and writes_before == 6, \
        f"the IDO completion passed {6 - writes_before} older posted writes from the root"
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def nullified_no_error(dut):
    """Nullified TLPs are discarded with no Nak and no Bad TLP error."""
    tb = TlTb(dut, seed=906, budget=100_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    before = await tb.error_counts()
    partner.nullify_count = 12
    for n in range(40):
        partner.send_tlp(tlpmod.mem_write(0x7_4000 + 128 * n, pattern(n, 128)))
    await tb.wait_for(tb.inbound_done, 20_000, "inbound writes on AXI")
    await tb.quiesce()
    after = await tb.error_counts()
    assert partner.stats["tx_nullified"] == 12
    assert partner.stats["rx_nak"] == 0, "the block Naked a nullified TLP"
    assert after[tl.ERR_BAD_TLP] == before[tl.ERR_BAD_TLP], "a nullified TLP counted as Bad TLP"
    assert after[tl.ERR_NULLIFIED] > before[tl.ERR_NULLIFIED], "nullified TLPs were not counted"
    tb.scoreboard.check_inbound_writes()
    tb.final_check()
