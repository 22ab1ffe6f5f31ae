# =============================================================================
# test_vc_modes.py : VC1 disable and TC/VC map writes
# =============================================================================

import cocotb

from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model import vc as vcmod
from frp_model.config import FC_P
from test_regs_ctm import RegsTb
from test_tl_env import pattern
from test_vc_negotiation import (INBOUND_VC0, INBOUND_VC1, VC0_MAP, VC0_TC, VC1_MAP, VC1_TC,
                                 closing_checks, expect_status, settle, vc_traffic)

REG_CTM_COUNT = 0x01C
MALFORMED_BIT = 1 << tl.ERR_MALFORMED
UNMAPPED_TC = 6
POSTED_STORE_BYTES = 16 * 1024


async def start_negotiated(dut, seed, **args):
    tb = RegsTb(dut, seed=seed, budget=300_000, **args)
    await tb.reset()
    await tb.bring_up()
    channel = vcmod.Vc1Channel()
    channel.entered_dl_active()
    await tb.bring_up_vc1(VC0_MAP, VC1_MAP)
    channel.enable()
    for fc_type, credits in tb.partner.vc1_credits.items():
        channel.initfc(1, fc_type, *credits)
    channel.fi2 = True
    channel.init2_set_sent()
    channel.step()
    return tb, channel


async def expect_ctrl(tb, want, what):
    value = await tb.read_checked(vcmod.REG_VC_CTRL)
    assert value == want, f"{what}: VC_CTRL {value:#010x}, expected {want:#010x}"


# =============================================================================
# Disable
# =============================================================================

@cocotb.test()
async def vc1_disable_idle(dut):
    """VC1 cleared while idle: VC_STATUS back to idle only, VC1 TCs unmapped, Malformed and DECERR after."""
    tb, channel = await start_negotiated(dut, 8201)
    await vc_traffic(tb, 8201)
    await settle(tb)
    # The partner is idle once its last Ack is queued, and VC1 is idle only
    # once that Ack has crossed the LPHY and the receive data link.
    await tb.wait_for(lambda: not tb.lphy.packer.busy(), 1000, "last Ack into the LPHY")
    await tb.cycles(16)
    await expect_status(tb, "idle before the disable", True, False, vcmod.NEGOTIATED, idle=True)
    await tb.clear_errors()

    # a masked Malformed TLP is logged and counted without containment
    await tb.write_mask(MALFORMED_BIT)
    assert channel.disable(idle=True) is None
    await tb.disable_vc1()
    await expect_status(tb, "after the disable", False, False, channel.state, idle=True)
    status = (await tb.vc_status())["value"]
    assert status == channel.status(idle=True) == vcmod.STATUS_IDLE, \
        f"VC_STATUS {status:#x} after an idle disable"
    await expect_ctrl(tb, tb.cfg.tc_map().ctrl(), "after the disable")

    # AXI requests on a former VC1 TC, and on a TC of neither map
    for tc in (VC1_TC, UNMAPPED_TC):
        _, immediate, error = vcmod.axi_request(tb.cfg.tc_map(), channel.ready, tc)
        assert immediate == tl.AXI_DECERR and error == vcmod.ERR_VC_UNMAPPED
        write = tb.axi_write_unchecked(EP_BAR32 + 0x3000 + 0x100 * tc, pattern(tc, 64), tc=tc)
        read = tb.axi_read(EP_BAR32 + 0x3000 + 0x100 * tc, 64, tc=tc)
        await write.wait()
        await read.wait()
        assert write.data.resp == immediate, f"TC{tc} write after the disable got {write.data.resp}"
        assert read.data.resp == immediate, f"TC{tc} read after the disable got {read.data.resp}"
        tb.errors.report(vcmod.ERR_VC_UNMAPPED, 2)

    # the partner still has VC1 in use and sends on it
    bad = tlpmod.mem_write(INBOUND_VC1 + 0x8000, pattern(8201, 64), tc=VC1_TC)
    head = tlpmod.decode(bad)
    assert vcmod.received_tlp(tb.cfg.tc_map(), head) == (None, "malformed")
    assert channel.tlp() == "malformed"
    tb.partner.send_tlp(bad)
    await tb.wait_for(lambda: not tb.partner.vc1.queue and not tb.partner.replay, 5000,
                      "TLP on the former VC1 TC sent")
    await tb.cycles(300)
    tb.errors.report(tl.ERR_MALFORMED)
    await tb.check_errors("after the disable")
    await tb.check_header_log(bad, tl.ERR_MALFORMED, "TLP on the former VC1 TC")
    assert tb.ram.read(INBOUND_VC1 + 0x8000, 64) == bytes(64), "the Malformed write reached memory"
    assert tb.dl_up and not int(dut.contain_o.value), "the masked Malformed TLP started containment"

    # VC0 unchanged
    tb.partner.disable_vc1()
    await vc_traffic(tb, 8202, tcs=(0, VC0_TC), reads=2)
    await closing_checks(tb)


@cocotb.test()
async def vc1_disable_busy(dut):
    """VC1 cleared with VC1 writes waiting for credits: VC_DISABLE, containment, VC1 still disabled after the restart."""
    tb, channel = await start_negotiated(dut, 8211, link_loss=True)
    tb.follow_bursts()
    await tb.clear_errors()
    partner = tb.partner
    partner.hold_credits(1)

    # VC1 writes beyond the partner's VC1 posted credits, so they wait queued.
    # A posted write gets OKAY once its TLPs are in the transmit queue
    # (Interface Specification, section 5.3), so the writes fill the whole
    # posted payload store (16 KiB, section 12.5) and 16 more wait at the AXI
    # intake for containment.
    # The link-loss scoreboard takes these as writes that may be cut short by
    # containment. Each one's TLP follows the one before in issue order.
    board = tb.scoreboard.outbound
    headers, data = partner.vc1_credits[FC_P]
    writes = []
    for n in range(min(headers, data // 16) + POSTED_STORE_BYTES // 256 + 16):
        address = EP_BAR32 + 0x6_0000 + 0x200 * n
        payload = pattern(8211 + n, 256)
        writes.append((board.write_issued(address, payload, VC1_TC),
                       tb.axi_write_unchecked(address, payload, tc=VC1_TC)))
    await tb.cycles(2000)
    status = await tb.vc_status()
    assert status["ready"] and not status["idle"], f"VC_STATUS {status['value']:#x} with VC1 writes queued"

    start = tb.cycle
    error = channel.disable(idle=False)
    assert error == vcmod.ERR_VC_DISABLE and tb.errors.starts_containment(error)
    await tb.disable_vc1()
    await tb.wait_for(lambda: int(dut.contain_o.value), 200, "containment after the VC1 disable")
    tb.log.info("containment %d cycles after the disable write started", tb.cycle - start)
    partner.hold_credits(1, False)

    # every queued write ends, in OKAY or in SLVERR from containment
    for index, write in writes:
        await write.wait()
        board.response(index, write.data.resp)
        assert write.data.resp in (tl.AXI_OKAY, tl.AXI_SLVERR), f"VC1 write got {write.data.resp}"
    slverr = sum(write.data.resp == tl.AXI_SLVERR for _, write in writes)
    assert slverr, "no VC1 write was answered by containment"

    await tb.wait_for(lambda: not int(dut.contain_o.value), 20_000, "containment end")
    await tb.bring_up(40_000)
    count = await tb.read_checked(REG_CTM_COUNT)
    assert count == 1, f"CTM_COUNT {count}, expected one containment"
    disabled = await tb.error_count(vcmod.ERR_VC_DISABLE)
    assert disabled == 1, f"VC_DISABLE counted {disabled} times"
    ctrl = tb.cfg.tc_map().ctrl()
    assert not ctrl & vcmod.VC_CTRL_VC1_EN
    await expect_ctrl(tb, ctrl, "after the restart")
    await expect_status(tb, "after the restart", False, False, vcmod.NOT_IN_USE, idle=True)

    # VC0 after the restart, the partner's VC1 discarded and counted
    partner.disable_vc1()
    await vc_traffic(tb, 8212, tcs=(0, VC0_TC), reads=2)
    await tb.wait_for(tb.inbound_done, 100_000, "inbound writes on AXI")
    await tb.quiesce()
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


# =============================================================================
# Map writes
# =============================================================================

@cocotb.test()
async def vc_map_write_enabled(dut):
    """Map writes while VC1 is enabled get PSLVERR and change no field (finding V6)."""
    tb, channel = await start_negotiated(dut, 8221)
    ctrl = tb.cfg.tc_map().ctrl()
    await expect_ctrl(tb, ctrl, "negotiated")
    before = await tb.error_counts()

    changes = [
        ("VC0 map", ctrl ^ (0x10 << vcmod.VC_CTRL_MAP0_SHIFT), 0xF),
        ("VC1 map", ctrl ^ (0x02 << vcmod.VC_CTRL_MAP1_SHIFT), 0xF),
        ("both maps", ctrl ^ (0x40 << vcmod.VC_CTRL_MAP0_SHIFT) ^ (0x40 << vcmod.VC_CTRL_MAP1_SHIFT), 0xF),
        ("maps with the enable cleared", (ctrl ^ (0x20 << vcmod.VC_CTRL_MAP1_SHIFT)) & ~vcmod.VC_CTRL_VC1_EN, 0xF),
        ("VC1 map byte alone", ctrl ^ (0x80 << vcmod.VC_CTRL_MAP1_SHIFT), 0x4),
    ]
    for what, value, strobe in changes:
        new, error = vcmod.vc_ctrl_write(ctrl, value, strobe)
        assert error and new == ctrl, f"model for {what}"
        await tb.apb.write(vcmod.REG_VC_CTRL, value, strb=strobe, error_expected=True)
        await tb._expect_slverr(vcmod.REG_VC_CTRL, 1, 1)
        await expect_ctrl(tb, ctrl, what)
        await expect_status(tb, what, True, False, channel.state)

    # writes that change no map are accepted
    for what, value, strobe in (("same value", ctrl, 0xF),
                                ("enable byte alone", ctrl, 0x1),
                                ("map bytes unchanged", ctrl | 0xFF00_0000, 0x6)):
        new, error = vcmod.vc_ctrl_write(ctrl, value, strobe)
        assert not error and new == ctrl, f"model for {what}"
        await tb.write_checked(vcmod.REG_VC_CTRL, value, strobe)
        await expect_ctrl(tb, ctrl, what)

    # the maps still steer traffic as before, which the scoreboard checks per TC
    await vc_traffic(tb, 8221)
    tb.partner_write(INBOUND_VC0 + 0x9000, pattern(3, 64), tc=VC0_TC)
    await closing_checks(tb, before)
